State streamer protocol models
==============================

Two Murphi models check the state streamer's protocol at the smallest sizes where requests collide. The first covers the messages on the AXI4 manager port. The second covers the record pipeline cycle by cycle, from the read of a record through its bin slot to its write-back, with the failed-write map. Both follow the state streamer section of the interface specification, and each counterexample they produced is now a testbench run.

You run them with ``make model``, which calls ``dv/murphi/run.sh`` with an output folder. The script needs ``rumur`` (Debian package rumur) and gcc, installs nothing and fails when either is missing. It compiles the generated C with ``-O2 -mcx16``, runs each verifier on two threads with a limit of 300 s, and checks deadlock as a state with no enabled rule. CI does not run it.

Models
------

=====================  ==================================================================  ==============================
Model                  Size                                                                Variables left undefined
=====================  ==================================================================  ==============================
``axi_messages.m``     Two reads and two writes outstanding, two beats per burst, one ID   Payload of an empty channel
                       each way, OKAY and SLVERR, one reset of either kind
``record_pipeline.m``  Four pulses of two bursts of two records, two prefetch slots, one   Free prefetch, write-buffer
                       write-buffer slot, two writes outstanding, a 1-bit tag               and response entries
=====================  ==================================================================  ==============================

In the message model the manager raises AR and AW while enabled, sends W from the cycle its AWVALID is raised, and takes R and B. The subordinate either accepts an AW at once or waits for that burst's W data, which AXI4 allows. Any beat that the receiving side does not expect in its state (an R with no read open, RLAST or WLAST on the wrong beat, a B before its W data) is an assertion.

In the pipeline model one rule is one bin slot. It takes the previous bin's new record from the gauge side and answers the current bin with HIT, LATE, SKIPPED, STALE, RERR or REINIT. Between two slots the memory side can accept reads, return R beats with or without an error, accept write bursts and return B with OKAY or SLVERR, in any order and any number, so every latency and every stall is covered. The streamer side likewise issues a read or a write at any time its rules allow, not only at the earliest. The model keeps, per burst, which pulse wrote the memory's content, and the failed-write map. Pulse 0 is reinitialized, and each of pulses 1 to 3 either is or is not.

Properties
----------

===================================================  ==============  ===================================================
Property                                             Model           Meaning
===================================================  ==============  ===================================================
idle leaves nothing in flight                        messages        When the manager is idle, the subordinate holds no
                                                                     read, write, W beat or response of it
outstanding bounds                                   both            Reads and writes never exceed their limits
drain can always reach idle                          messages        From every state, idle is reachable (liveness)
stale record accepted as hit                         pipeline        A HIT carries the previous pulse's own write
unconsumed slot left behind, served out of order     pipeline        Prefetch slots are used in order, each record once
record lands in the wrong burst                      pipeline        Write bursts collect their own records
clear map bit means memory is current                pipeline        A clear bit means memory holds the burst's latest
                                                                     resolved write
every write can complete                             pipeline        From every state, the write side can drain
                                                                     (liveness)
deadlock                                             both            No state without an enabled rule
===================================================  ==============  ===================================================

Results
-------

These figures are from ``make model`` on two threads.

=====================  ========  ===========  ==========  ===========
Model                  Result    States       Rules       Time
=====================  ========  ===========  ==========  ===========
``axi_messages.m``     pass      6,400        30,492      below 1 s
``record_pipeline.m``  pass      2,144,982    12,452,652  46 to 52 s
=====================  ========  ===========  ==========  ===========

The script also runs copies of the models with deliberate faults switched on, and it fails unless each copy finds the error listed. These faults exist only in those copies. Each one removes a rule of the specification, its counterexample shows why the rule is needed, and the testbench run in the last column covers that case.

========================  ====================================  ==================================  ============================
Copy                      Deliberate fault                      Error found                         Testbench run
========================  ====================================  ==================================  ============================
axi_reset_alone           Block reset alone while traffic is    idle leaves nothing in flight       streamer_drain,
                          in flight                                                                 streamer_reset_mid
axi_w_waits_aw            WVALID waits for AWREADY              deadlock                            streamer_wfirst
pipe_no_map               Map ignored, tag check only           stale record accepted as hit        streamer_dr3_slverr,
                                                                                                    streamer_dr3_awready
pipe_okay_clears          Every OKAY clears the bit             clear map bit means memory is       streamer_superseded
                                                                current, and with that invariant
                                                                off, stale record accepted as hit
pipe_supersede_issued     A drop supersedes only writes         as above                            streamer_superseded_aw
                          already issued on AW
pipe_no_raw               Read issued before the previous       stale record accepted as hit        streamer_raw_garbage
                          pulse's write is resolved
========================  ====================================  ==================================  ============================

The counterexamples are short. Without the map, a burst whose writes fail twice holds a record two pulses old whose 1-bit tag matches (sixteen failed writes with the 4-bit tag). When a drop leaves the bit set and an older write of the same burst then returns OKAY and clears it, the next pulse accepts the older record. The same happens when the older write is still waiting in the write buffer at the drop, so a drop must supersede every older write of its burst that has not returned B, issued or not. A read issued before the previous pulse's write is resolved can return memory that was never written, whose tag matches by chance.

Decisions
---------

These choices were made while writing the models. They agree with the state streamer section of the interface specification.

- WVALID can rise from the cycle after AWVALID rises and never waits for AWREADY. The manager also never sends W data for a burst whose AWVALID has not been raised, so a drain that stops new AWs cannot leave W data without an address.
- A reset of the block alone is allowed only when it is idle. Otherwise the AXI partner must be reset with it.
- A burst whose read is not issued by the request for its first bin is skipped whole.
- The failed-write bit is sampled when the read is issued, and the read waits until every earlier write attempt up to the previous pulse's attempt for the same burst is resolved.
- Memory that was never written is taken to hold a matching tag, which is the worst case.

What the models leave out
-------------------------

The models do not contain record data, addresses or the state base, so a change of state area is not modelled, only reinitialized pulses. The record pipeline has no drain or reset, keeps ENABLE high, answers each bin from one beat instead of half a beat, delivers the gauge record one slot after the request instead of 40 cycles, and has no issue rate limits. The message model does not carry which burst a beat belongs to. The outstanding bounds of 32 and the buffer sizes of the product are covered only by the testbench.

Bounded proof of the RTL
------------------------

A SymbiYosys harness (``dv/formal``) drives ``jd_state_streamer`` with one full-length pulse that is not reinitialized, one request every two cycles, the gauge record 40 cycles later, and a memory side that is free except that it must follow AXI4 (R and B only for open transactions, held until accepted). You run it with ``make formal``. The properties are immediate assertions on counters in the harness:

- Reads raised and not completed, and writes accepted and not answered, never exceed 32.
- ARVALID and AWVALID are held with a stable payload until accepted.
- Reads ascend in burst order and never start a burst whose first bin was asked for two or more cycles earlier.
- Writes ascend in burst order and each is issued only after its last record.
- ``rec_rsp_o`` is valid exactly 8 cycles after each request.

The proof is bounded at a depth of 120 cycles (smtbmc with yices) and passed in about 24 minutes. Two sanity tasks check that the depth reaches the traffic: a deliberately false assertion on the read count fails at step 51, where the second read is raised, and one on the write count fails at step 110, where the first write burst is accepted. At this depth the streamer raises only a few reads and one write, so the outstanding bounds of 32 are not reached and hold trivially, and the read-after-write interlock and the failed-write map are not exercised. The unbounded proofs with stated latency bounds are not written.

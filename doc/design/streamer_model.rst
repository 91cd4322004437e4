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

Bounded proofs of the RTL
-------------------------

Two SymbiYosys harnesses in ``dv/formal`` drive ``jd_state_streamer`` alone, and a third drives the failed-write map alone (see the failed-write map in the state streamer design). ``make formal`` calls ``dv/formal/run.sh`` with an output folder and runs the tasks of the first and third harnesses. You run the tasks of the second harness by name, with ``bash dv/formal/run.sh FOLDER map reach_hit reach_map_stale``, because they do not finish on a shared machine (see the results below). The script runs two tasks at a time and fails when a task ends with any result other than the expected one, including an error, an undecided result or its time-out of 50 minutes. The properties are immediate assertions on auxiliary state in the harness, because the Yosys front end takes no implications or sequences.

The first harness (``streamer.sby``) sends one full-length pulse that is not reinitialized, one request every two cycles and the gauge record 40 cycles later. Its memory side is free except that it must follow AXI4 (R and B only for open transactions, held until accepted). It checks these properties:

- Reads raised and not completed, and writes accepted and not answered, never exceed 32.
- ARVALID and AWVALID are held with a stable payload until accepted.
- Reads ascend in burst order and never start a burst whose first bin was asked for two or more cycles earlier.
- Writes ascend in burst order and each is issued only after its last record.
- ``rec_rsp_o`` is valid exactly 8 cycles after each request.

The second harness (``streamer_map.sby``) is cut down so that a pulse ends and the next one reads within a short depth. It sends four pulses of one burst (32 bins), each with its own state base, pulse 0 reinitialized and pulses 1 to 3 not. A free input chooses when each pulse starts after the previous one ended. The gauge record follows its request by 10 cycles, which the specification allows because it only bounds the delay at 64. The map macro is replaced by a model that keeps its first four words in flops and asserts that no other word is addressed, which is enough for burst 0. The subordinate accepts every AR, AW and W at once. RVALID, BVALID, both responses (OKAY, EXOKAY, SLVERR, DECERR) and the tags of the records read are free, and the other record bits are zero. Because the pulses start one after another, the solver can place a request before, on or after the cycle of its R beat. It checks these properties:

- No read is issued for the reinitialized pulse, and reads ascend pulse by pulse.
- A read for pulse n is raised only after the B of every write of pulses 0 to n-1 was accepted in an earlier cycle (read-after-write interlock).
- A read is never raised two or more cycles after the request for its first bin.
- Every response has the status that the rule table of the specification gives, from the AR cycle, the R beat cycle and response, the record tag and the failed-write bit sampled at the AR. An R beat accepted in the cycle of the request counts as arrived. The harness sets its copy of the failed-write bit on an error response and clears it on OKAY, which is the whole rule when no attempt is dropped. HIT and STALE carry the tag read, and every other status carries a zero record.

Results
~~~~~~~

=====================  ======  ========  ======================================  ==============
Task                   Depth   Engine    Result                                  Time
=====================  ======  ========  ======================================  ==============
``bounds``             120     yices     pass                                    about 24 min
``sanity_reads``       120     yices     fails at step 51 as intended
``sanity_writes``      120     yices     fails at step 110 as intended
``map``                112     bitwuzla  undecided, stopped at step 83           21 min
``reach_hit``          112     bitwuzla  undecided, solver killed at step 82     20 min
``reach_map_stale``    112     bitwuzla  not run
=====================  ======  ========  ======================================  ==============

The first three rows are from ``make formal`` on the design with the failed-write map in flops. On the current design, with the map in a RAM, ``bounds`` was run once on a heavily loaded shared machine and reached the script's 50-minute limit while checking step 87, with no assertion failed in steps 0 to 86, so it is undecided there. The last three are from ``dv/formal/run.sh`` with the tasks named. The ``reach`` tasks hold a deliberately false assertion each, so they would show that the depth reaches the case. ``reach_hit`` claims that no response is HIT, which can first fail when pulse 1 reads its burst after the B of pulse 0 and hits. ``reach_map_stale`` claims that no response is STALE with a matching tag, which can fail when pulse 0's write ends with an error response and pulse 1's bins are STALE through the map bit alone.

The second harness is therefore not a result yet. In ``reach_hit`` the solver was killed by the operating system for lack of memory at about 8.8 GB, and ``map`` was stopped at the same size to protect other jobs on the machine. No assertion failed in steps 0 to 82 of ``map``. By the estimate of the harness timing the first read of pulse 1 can be raised at about step 96 and its first response appears at about step 105, so within step 82 only the interlock's waiting side was checked (no read raised before the B), and neither a HIT nor the map bit was reached.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

Both proofs are bounded, so a fault that needs more cycles than the depth is not found. The unbounded proofs with stated latency bounds are not written. The first harness raises only a few reads and one write within its depth, so the outstanding bounds of 32 hold trivially, and it does not exercise the interlock or the map. Even at its full depth, the second harness would reach the interlock and the map for burst 0 of pulse 1 only. It keeps ENABLE high, so no attempt is dropped or discarded, and the superseded-write rule, the drain and the write-buffer limit of 16 are not reached. Its subordinate never stalls AR, AW or W, and only the record tags carry data. These cases are exercised only in simulation, by the testbench runs ``streamer_superseded``, ``streamer_superseded_aw``, ``streamer_drain``, ``streamer_dr12_3us`` and ``streamer_stress``.

The time per step grows with the depth, to about half a minute per step beyond step 80. A harness that reaches the B of the first write cannot be much shorter, because that write needs all 32 records of a burst (64 cycles of requests) before its W beats. Yices and bitwuzla took about the same time (50 s) for the first 13 steps of an earlier form of this harness, with fixed response timing. Bitwuzla stopped once on an internal assertion with an earlier form of this harness, in which AR, AW and W readiness were free as well. Such a stop ends the task with an error, which the script counts as a failure. abc bmc3 was tried and dropped, because its bit-level model used about 3 GB by step 50 and was still growing. abc pdr was not tried.

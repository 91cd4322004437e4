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

In the message model the manager raises AR and AW while enabled, sends W from the cycle its AWVALID is raised, and takes R and B. ENABLE can be set and cleared at any time, also before a drain has reached idle. The subordinate either accepts an AW at once or waits for that burst's W data, which AXI4 allows. Any beat that the receiving side does not expect in its state (an R with no read open, RLAST or WLAST on the wrong beat, a B before its W data) is an assertion.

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

These figures are from ``make model`` on two threads on a shared machine, whose load sets the time.

=====================  ========  ===========  ==========  ===========
Model                  Result    States       Rules       Time
=====================  ========  ===========  ==========  ===========
``axi_messages.m``     pass      6,400        33,684      below 1 s
``record_pipeline.m``  pass      2,144,982    12,452,652  31 to 107 s
=====================  ========  ===========  ==========  ===========

The script also runs copies of the models with deliberate faults switched on, and it fails unless each copy finds the error listed. These faults exist only in those copies. Each one removes a rule of the specification, its counterexample shows why the rule is needed, and the testbench run in the last column covers that case.

========================  ====================================  ==================================  ============================
Copy                      Deliberate fault                      Error found                         Testbench run
========================  ====================================  ==================================  ============================
axi_reset_alone           Block reset alone while traffic is    idle leaves nothing in flight       streamer_drain,
                          in flight                                                                 streamer_reset_mid
axi_w_waits_aw            WVALID waits for AWREADY              drain can always reach idle         streamer_wfirst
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

Because ENABLE can always be set or cleared in the message model, a port that can no longer move shows up there as a violation of the liveness property, not as a state without an enabled rule. The counterexamples are short. Without the map, a burst whose writes fail twice holds a record two pulses old whose 1-bit tag matches (sixteen failed writes with the 4-bit tag). When a drop leaves the bit set and an older write of the same burst then returns OKAY and clears it, the next pulse accepts the older record. The same happens when the older write is still waiting in the write buffer at the drop, so a drop must supersede every older write of its burst that has not returned B, issued or not. A read issued before the previous pulse's write is resolved can return memory that was never written, whose tag matches by chance.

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

Formal proofs of the RTL
------------------------

``make formal`` calls ``dv/formal/run.sh`` with an output folder. It runs the SymbiYosys tasks below on small sizes of the same RTL, set by the parameters of ``jd_state_streamer`` (``Slots``, ``WriteBursts``, ``MaxWrites``, ``MapRamWords``) and of ``jd_stream_fail_map`` (``Bursts``, ``RamWords``), with the RAM wrapper keeping the small RAMs in flops. The script runs up to ``FORMAL_JOBS`` tasks at once (the number of cores, at most 8) and stops a task after ``FORMAL_TIMEOUT`` seconds (480), or after ``FORMAL_TIMEOUT_LONG`` seconds (900) for ``order`` and ``FORMAL_TIMEOUT_ONCE`` seconds (2,400) for ``once``, which take longer. CI gives the whole target about 15 minutes. It prints PASS, FAIL or XFAIL for each task, and it fails when any task ends with another result than the expected one: an assertion failure, an undecided proof (UNKNOWN), a time-out, an error or a log without a result. XFAIL is a counterexample on a task listed as a known issue in the script, and no task is listed. You run a single task with ``bash dv/formal/run.sh FOLDER TASK``.

The Yosys front end takes immediate assertions and concurrent assertions of one expression only, so each harness keeps auxiliary state and checks its properties as immediate assertions. The scripts read the RTL with ``FORMAL`` defined and ``SYNTHESIS`` undefined, so the streamer's and the map's own concurrent assertions of one expression are proved with the harness (the bounded exactly-once tasks are the exception, see below). The few that use a sequence or a loop over a memory (``a_reset_quiet`` and ``a_read_after_write``) are left out there under ``FORMAL`` and run in simulation only. The time base's script reads the RTL without ``FORMAL``, because several of the time base's assertions are sequences, so its harness states the invariants that its proof needs itself.

Harnesses
~~~~~~~~~

The streamer harness (``streamer.sby``, module ``jd_stream_formal``) builds the small configuration of the state streamer specification: 2 prefetch slots, a write buffer of 2 bursts, at most 2 writes outstanding and the failed-write map in 64 words of flops. Bursts keep their product size of 16 beats and 32 records. Pulses have 96 bins (three bursts) and start whenever a free input asks after the last one ended, with one request every two cycles and the gauge record 4 cycles after each request. Whether a pulse is reinitialized is free when its ring entry first appears, and in any cycle the entry of a pulse whose bin 0 has not been asked for can be rewritten as reinitialized with the same seq, as an ARM does. A free input can refuse a launch, as the capture does: the pulse uses up its seq and its ring entry, and none of its bins is asked for. Two launches in a row are never refused. ENABLE can fall and rise again in any cycle, and a window can open while it is low. A reset can come in any cycle, also in mid-pulse, and resets the subordinate and the gauge delay line with the device. The memory side follows AXI4 and is free otherwise, with any read data and any response code, so records can arrive after their bins, writes can be held until attempts are dropped, and B and R errors set the failed-write map and reach its lookups. The harness launches at most 16,384 pulses after each reset, so that the 16-bit sequence numbers never wrap (see what the proofs leave out).

The ``order`` task proves these properties by k-induction (smtbmc with bitwuzla, induction length 8), so they hold at every depth, together with every one-expression assertion of the streamer's RTL:

- Reads raised and not completed never exceed the 2 slots, and writes accepted and not answered never exceed 2 (32 each in the product, checked there by ``a_read_bound`` and ``a_write_bound``).
- ARVALID and AWVALID are held with a stable payload until accepted (``a_ar_stable``, ``a_aw_stable``).
- Reads of a pulse ascend in burst order, none twice, and never start a burst whose first bin was asked for (``a_read_order``, ``a_read_ahead``). A prefetch slot is used only by its own pulse and burst, in order (``a_use_order``).
- Writes of a pulse ascend in burst order and each is issued only after its last record (``a_write_order``, ``a_write_complete``).
- Every write attempt is issued on AW once or counted on the ``dropped`` event once, and none is left when the drain has ended (``idle_o`` high). In simulation ``a_write_accounted`` and ``a_write_drained`` in ``dv/sva/jd_stream_once_sva.sv`` check the same on every streamer testbench run.
- ``rec_rsp_o`` is valid exactly 8 cycles after each request, whatever the memory does (``a_rsp_latency``).
- Every response that is LATE, SKIPPED, STALE or RERR is counted on its own event in the same cycle, and no event comes without one (``a_late_counted``, ``a_skipped_counted``, ``a_stale_counted``, ``a_rerr_counted``).
- Drops reach the failed-write map at least 32 cycles apart (``a_drop_spacing``), and the map's queue never overflows (``a_map_queue_bound``).
- No response of a pulse whose bin 0 request does not follow that of the previous seq, that is the pulse after a refused launch, is HIT, whatever the memory returns (``a_refused_no_hit``).

Induction needs invariants that tie the state together, so that it starts only from states that a reset can reach. Those that hold in the design are assertions in the RTL's own assertion blocks, and the streamer testbench runs check them in simulation as well:

=========================  =================================================================================
Module                     Invariants
=========================  =================================================================================
``jd_stream_write``        Queue pointers in order from resolve to collect, queue flags set exactly for the
                           attempts not yet resolved, W beats read ahead and their last flags, one burst
                           collected at a time, attempts ascending through the queue from the last AW to the
                           last attempt, records following the bin stream, and the spacing of drops
``jd_stream_read``         Sequence links of the read pointer, the read pointer valid once a pulse has been
                           asked for and past the last read and the last request of its pulse, the newest
                           slot holding the last read, slots ascending from the use pointer, the request
                           pipeline, and a burst in arrival only for an issued read
``jd_state_streamer``      One map lookup in flight for each slot waiting for its bit, and BREADY following
                           the room in the map's queue
=========================  =================================================================================

The harness adds the invariants that concern its stimulus and its subordinate: the subordinate's counts of requests and responses against the streamer's queue pointers, the records in flight following the bin stream one every two cycles, the read side's pulse and read pointer within the pulse being asked for and the next, and every sequence number held in the streamer belonging to a pulse already launched.

The ``sanity_reads``, ``sanity_writes``, ``reach_drop`` and ``reach_refused`` tasks run the same harness by bounded model checking with a deliberately false assertion each, to show that a second read, an accepted write, a dropped attempt and a record read from memory for the pulse after a refused launch can happen, so the environment of the proof is not empty. ``reach_refused`` holds the stimulus to one steady stream with one refusal, a subordinate that answers as early as AXI allows and no error response, and checks only steps 268 to 290, because a run that checked every step had not passed step 252 in 15 minutes. They read the RTL without ``FORMAL``, which leaves the assertions and their auxiliary state out and keeps the runs short, and ``sanity_writes`` holds the stimulus to one steady stream of pulses without a reset or a drain.

The three streamer harnesses share the reset hold, the gauge delay line, the subordinate rules and the device instance in ``jd_stream_formal_bench.sv``. The exactly-once harness (``streamer_once.sby``, module ``jd_stream_formal_once``) builds the small configuration of the exactly-once bounds in the state streamer section of the interface specification: 2 prefetch slots, a write buffer of 2 bursts and at most 2 writes outstanding. It sends a reinitialized pulse and then one that is not, both of 64 bins (two bursts) with the same geometry, 136 cycles apart, one request every two cycles and the gauge record 4 cycles after each request. The ring also holds the next pulse, so the read-ahead runs on into it. The memory side follows AXI4 and keeps the bounds of that configuration, and is free otherwise, with any response code:

- ARREADY and AWREADY are low for at most 1 cycle in a row while their VALID is high.
- RVALID for beat j of a read is high at most 8 + 2j cycles after the later of its AR handshake and the last beat of the read before it.
- WREADY is low for at most 1 cycle in a row while WVALID is high.
- BVALID is high at most 2 cycles after the later of the cycle in which the write's AW and last W beat have both been accepted and the previous B handshake.

The harness checks these properties:

- No response is LATE or SKIPPED and no attempt is dropped (``late``, ``skipped`` and ``dropped`` never fire). Every response of the reinitialized pulse is REINIT and every response of the other pulse is HIT, STALE or RERR, so each of its records was read from memory.
- Read n is raised for burst n mod 2 of pulse n/2 + 1, and only after write n has its B response. Reads are therefore issued once per burst, in order, each after the previous pulse's write of its burst.
- Write n is raised for burst n mod 2 of pulse n/2, only after its last record, and the last W beat of every burst is accepted within 40 cycles of its last record. With no drop, each burst is written exactly once.

The read data of the four small RAMs is left free in every cycle in this harness (a ``cutpoint`` command in the script). It only decides between HIT and STALE, which no property here tells apart, so the proof covers every memory content, and the RAM words stay out of each step. The bounded tasks read the RTL without ``FORMAL``, so the RTL's own assertions are not part of them. With them, the bounded run reached only step 175 of 312 in 12 minutes (abc bmc3) or step 118 in 6 minutes (smtbmc), so the bounded run leaves them to ``once_induct`` below. The same exactly-once property runs in simulation as ``a_once_read``, ``a_once_no_late`` and ``a_once_no_drop`` in ``dv/sva/jd_stream_once_sva.sv``, which the streamer testbench binds to ``jd_state_streamer`` with the product bounds of the interface specification. The module also watches the memory side, checks only while every bound has held since reset, ``enable_i`` has stayed high and a reinitialized pulse has started, and prints at the end of a run whether the bounds were kept and how many responses it checked.

``once_induct`` proves the exactly-once properties of this harness at every depth by k-induction (smtbmc with yices, induction length 16). It reads the RTL with ``FORMAL`` defined, so the RTL's own assertions are proved in this environment too, and defines ``ONCE_INDUCT``, which adds the harness's invariants and a witness. Every invariant is an assertion, none is assumed, and the environment keeps the assumptions of ``once`` unchanged. The invariants of ``order`` could not be assumed here, because ``order`` proves them in a different environment (96-bin pulses with free gaps, resets, drains, ARM rewrites and a ring that follows the pulse being asked for, on a memory side without the exactly-once bounds). They are stated again for this stimulus and asserted:

===================  ======================================================================================
Group                Invariants
===================  ======================================================================================
Stimulus             Pulse and position as a function of the time since reset, the gauge delay line, the
                     write side's input register and last record
Write side           The collect pointer, the last attempt and the attempt queue, each attempt n holding
                     burst n mod 2 of pulse n/2, the buffer addresses, the AW register, no drop
Subordinate          The counts of requests and responses against the queue pointers, as in ``order``, and
                     every wait and age within its bound
Read side            The read side's pulse, read pointer and last read, as in ``order``, the slot table
                     and slot pointers, the AR register, and the use pointer as a function of time
Deadlines            For burst n with its last record in cycle C(n): AW accepted by C(n) + 6, W beat j by
                     C(n) + 10 + 2j, B by C(n) + 46, read n accepted by C(n) + 60 and its R beat j by
                     S(n) + 10 + 2j, where S(n) is that deadline or 39 cycles after S(n - 1), whichever is
                     later, and the read's age at least the time since S(n)
Failed-write map     At most one queued update, and the map busy only within 5 cycles of a B response
===================  ======================================================================================

The deadlines are what the earlier k-induction run lacked. With each attempt's B response due a fixed time after its last record, a write backlog cannot build up, and with each read's data due a fixed time after the read's deadline, no bin is late. Each deadline carries a few cycles of margin, and the proof checks all of them.

The witness is a pulse and burst that the solver chooses in the first cycle and holds, with counts of the reads and of the AWs issued for it. It must be read at most once and written at most once, and it must be read by its read deadline if its pulse is not reinitialized (pulse 1 and the read-ahead into pulse 2) and written by C(n) + 40 if its pulse is 0 or 1. In simulation, no burst read or written twice is checked by ``a_read_order``, ``a_read_next`` and ``a_write_order`` and, for writes, ``a_write_accounted``, and every burst read and written by ``a_once_read`` and ``a_once_no_drop``. The witness deadlines are those of the small configuration and have no simulation counterpart.

The map harness (``fail_map.sby``) is described in the failed-write map part of the state streamer design.

The time base harness (``time_base.sby``, module ``jd_time_base_formal``) drives ``jd_time_base`` through a model of the control unit's registers. In any cycle it can start an APB write of free data to ADDEND_NS, ADDEND_FRAC, REF_INTERVAL, the two latencies, PPS_WIDTH, the step registers, CMD.STEP or SERVO_CTRL.LOOP_EN, and servo step requests with free fields are possible in any cycle. The registers start with any value that the rules allow. The control's write rules from the registers and timing sections of the interface specification are assumptions, or for the refusals a model of the control's decision, each named in the harness after its rule:

- One transfer at a time, a setup cycle and then an access cycle, and an accepted write reaches ``tb_regs_i`` in the cycle after its access cycle.
- A write to ADDEND_NS or ADDEND_FRAC is refused when STATUS.STEP_BUSY (``step_busy_o`` or a held software request) or LOOP_EN is 1 in its setup cycle. A write to REF_INTERVAL or a latency is refused when LOOP_EN is 1. CMD.STEP is refused when STATUS.STEP_BUSY is 1, or when LOOP_EN is 1 and the step is not of whole seconds.
- An accepted CMD.STEP is held on ``sw_step_i`` until the time base takes it.
- ADDEND lies from 1 ns to below 8 ns, and the step registers are not written while STATUS.STEP_BUSY is 1.
- A servo step comes only in a cycle after one with LOOP_EN at 1.

The rule that refuses the addend and latency writes while the scheduler is armed is left out, which only allows more writes. REF_INTERVAL takes any value, because the time does not depend on it. The harness checks four properties:

- The nanoseconds stay below 10^9.
- The time never decreases, except in the cycle that ``step_o`` names seven cycles ahead and at the wrap of the seconds.
- A forward step (seconds and nanoseconds not negative, seconds below 2^46) never moves the time back.
- In the cycle after the time base loads a step or a resynchronization, the time is the time of the cycle before plus the addend that the counting rule gives, plus the step that ``step_o`` named (zero for a resynchronization), as in the time steps table of the interface specification.

The same properties run in simulation as ``a_tb_ns_range``, ``a_tb_forward``, ``a_tb_forward_step`` and ``a_tb_count`` in ``dv/sva/jd_time_base_sva.sv``, which the servo, timing and top-level benches bind to ``jd_time_base``. ``a_tb_count`` is stronger than the last formal property: it checks the counting rule in every cycle from the seventh after reset, on the time as one number of 2^-32 ns.

``time_base`` passes with every rule above. Before the time base restarted a sequence whose addend changes in its first two cycles (timing design section), this task failed at step 70. In that counterexample the resynchronization that leaving reset starts began in the setup cycle of an ADDEND_FRAC write. STATUS.STEP_BUSY was still 0 in that cycle, so the control took the write, and at J the time moved back by 59 times the increase of the addend, with no step notice. The timing test ``addend_step_race`` runs this case through APB, and a CMD.STEP straight after an ADDEND_NS write as well. Depth 75 reaches J of a sequence that starts in R + 3 (step 70), but the latest J of a restarted one is step 75, just beyond it. A run at depth 76 also passed, in 511 s of wall time, which is over the time limit of a task, so CI runs depth 75.

``time_base_prove`` and ``time_base_exact`` prove the four properties without a depth bound by k-induction, under one further assumption that is not a control rule. The fraction of ADDEND is 0, 1, 0xE000_0000 (the product) or 0xFFFF_FFFF, while ADDEND_NS takes every value from 1 to 7. Every other register, the step amounts and the times are free. The harness adds invariants: the carry, top-block and next-second flags of the counter, the addend delay registers against the register's history, the addend of a sequence from its third cycle on, no accepted addend write landing from a sequence's second cycle on or while it waits to restart, the time since a sequence's snapshot as the number of cycles times the addend, and each stage of the step sequence (fraction sum and carries, nanosecond sum and its reduction below 10^9, seconds, top-block flag) as a flat sum of the snapshot, the step and 64 addends. ``time_base_prove`` proves the invariants and the first three properties. ``time_base_exact`` assumes them and proves the fourth, which is sound because the first task proves them for every reachable state under the same assumptions, and it keeps each task below three minutes (as one task they took 341 s in an earlier run). In a copy of the RTL in which the step sequence adds the fraction of 32 addends instead of 64 (a planted fault in that copy only), ``time_base`` fails at step 70, where only the fourth property can fail, and ``time_base_prove`` fails its induction step. The first three properties alone do not see that fault, because its error is smaller than one addend.

Results
~~~~~~~

The streamer rows below are from runs of ``bash dv/formal/run.sh`` on a shared 8-core machine, beside other proofs and simulations at a load average of 10 to 15. ``order``, the sanity and reach tasks and ``once_induct`` ran with ``FORMAL_JOBS=2``, and ``once`` and ``once_tight`` each ran as a task of its own beside them. The map rows are from a run of those tasks alone with ``FORMAL_JOBS=3``, at a load average of about 15. The time base rows are from runs of its six tasks with the same script, up to three at a time, at a load average of 8 to 9. The rows of the four placement tasks and of ``reach_refused`` are from runs of the final RTL beside a layout and other proofs, with ``order`` at 107 to 126 s in the same runs. ``once_induct`` was run beside ``once`` at a load average of 12 to 15, and took 55 s to 121 s in four runs. With the tasks spread over 8 free cores the wall time of ``make formal`` is set by the longest task, ``once``.

============================  ===========================  ==========  ==================================  ==========
Task                          Engine                       Depth       Result                              Time
============================  ===========================  ==========  ==================================  ==========
``order``                     smtbmc bitwuzla, induction   unbounded   pass                                285 s
``sanity_reads``              abc bmc3                     40          fails at step 17 as intended        46 s
``sanity_writes``             abc bmc3                     90          fails at step 76 as intended        185 s
``reach_drop``                abc bmc3                     24          fails at step 12 as intended        23 s
``reach_refused``             abc bmc3 from step 268       290         fails at step 273 as intended       145 s
``once``                      abc bmc3                     312         pass                                1,150 s
``reach_once``                abc bmc3                     312         fails at step 292 as intended       152 s
``once_tight``                abc bmc3                     160         fails at step 123 as intended       6 s
``once_induct``               smtbmc yices, k-induction    unbounded   pass                                102 s
``map_bit``                   smtbmc yices, k-induction    unbounded   pass                                13 s
``map_queue``                 smtbmc yices, k-induction    unbounded   pass                                1 s
``reach_set``                 abc bmc3                     20          fails as intended                   2 s
``reach_full``                abc bmc3                     20          fails as intended                   2 s
``time_base``                 abc bmc3                     75          pass                                87 s
``time_base_prove``           smtbmc yices, k-induction    unbounded   pass                                81 s
``time_base_exact``           smtbmc yices, k-induction    unbounded   pass                                101 s
``reach_step_back``           abc bmc3                     75          fails as intended                   19 s
``reach_rollover``            abc bmc3                     75          fails as intended                   18 s
``reach_addend``              abc bmc3                     80          fails as intended                   1 s
``time_base_place``           smtbmc bitwuzla, induction   unbounded   pass                                108 s
``time_base_place_bmc``       abc bmc3                     79          pass                                422 s
``time_base_interval_hit``    abc bmc3                     74          pass                                113 s
``reach_place``               abc bmc3                     80          fails as intended                   42 s
============================  ===========================  ==========  ==================================  ==========

The ``sanity`` and ``reach`` tasks hold a deliberately false assertion each, which shows that the depth reaches the case: a second read, the first accepted write and a dropped attempt in the streamer harness, a lookup of a set bit and a low BREADY in the map, and under the assumptions of ``time_base_prove`` a backward step (step 70), a nanosecond rollover (step 71) and a written addend reaching the counter (step 11) in the time base. The time base reach tasks leave out the other properties. ``once_tight`` runs the exactly-once harness with a period of 112 cycles, below the bound of 123, and fails at step 123, where the first bin of the second pulse is answered LATE. It shows that the exactly-once properties can fail and that the period bound is needed.

The earlier unbounded attempt at the exactly-once proof, by abc pdr without the invariants of ``once_induct``, is run only by name, because it does not finish within the time limit of a task:

=================  ===========  =========  ===============================================  ==========
Task               Engine       Depth      Result                                           Time
=================  ===========  =========  ===============================================  ==========
``once_prove``     abc pdr      unbounded  undecided, stopped at frame 81 by a 600 s limit  600 s
=================  ===========  =========  ===============================================  ==========

Depth 312 covers every response of both pulses (the last at step 273) and the deadline of the last W beat of the second pulse (step 309), and ``reach_once`` holds a deliberately false assertion that both have happened. In a copy of the RTL in which the read side frees a prefetch slot one request early (a deliberate fault that exists only in that copy), ``once`` fails at step 209 on a SKIPPED response, after 129 s. With the same copy ``once_induct`` is not proved: its induction step fails on the invariant of the use pointer after 102 s. That is the expected result for a faulty design, but not a counterexample, because its base case reaches only 16 steps. ``once`` took from 427 s to 1,150 s with one to three other tasks beside it at a load average of 5 to 20, so its limit is 2,400 s. The time also depends on the order in which Yosys takes the harness's registers. A move of shared harness logic into another module, which left the netlist the same in size, made ``once`` run past 1,200 s in one try and past 3,000 s in another, so that move was not made. The time of ``once_prove`` was taken with one other task beside it, when the small RAMs still started at zero instead of having free read data. With larger bounds (address wait 2, read latency 16, write stall runs of 2, B latency 4, gauge delay 10 and periods of 160 to 200 cycles) abc bmc3 needed minutes per step from the step at which the first read of the second pulse must arrive and did not finish, so the small configuration uses the smaller bounds.

The short-pulse harness (``streamer_map.sby``: ``map``, ``reach_hit``, ``reach_map_stale``) is run only by name as well. In a run of ``make formal FORMAL_TASKS=map`` beside one other proof, at a load average of about 11, abc bmc3 reached step 105 of 112 and was stopped undecided by the 480 s limit of a task.

What the proofs leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The ``order`` proof holds at every depth, but only within its environment: the small configuration, one window of 96 bins at one state base, a gauge delay of 4 cycles, and one request every two cycles. The harness launches at most 16,384 pulses after each reset, which keeps the 16-bit sequence numbers from wrapping. The streamer compares sequence numbers modulo 2^16 (the read interlock takes the sign of their difference), so a write whose B response is held back for 32,768 pulses or more would be taken for a newer one, and the order assertions, which compare sequence numbers for equality, would misjudge a stall of exactly 65,536 pulses. Such stalls are far outside the bounds of the interface specification and are not covered. The proof checks that every response is counted under its status, but not which status is right. The short-pulse harness, which checks every response status, the read-after-write interlock and the map bit over four pulses, does not finish within the CI budget. These cases are covered in simulation by the testbench runs ``streamer_superseded``, ``streamer_superseded_aw``, ``streamer_drain``, ``streamer_dr12_3us`` and ``streamer_stress``.

The exactly-once proofs cover a reinitialized pulse, one pulse that is not and the read-ahead into the next, at the small configuration with the small bounds. ``once`` is bounded at depth 312. ``once_induct`` holds at every depth, but its stimulus ends after the two pulses, so beyond depth 312 it adds the last read of the read-ahead and the cycles after it, in which the streamer must stay quiet. It also proves the RTL's own assertions in this environment, which ``once`` leaves out. Its deadlines are tied to the time since reset, so it says nothing about a longer run of pulses. A longer run of pulses, pulses of more than two bursts and a reset in mid-pulse are not part of either proof, and a drain or a dropped attempt lies outside the conditions of exactly-once service. A k-induction run of the exactly-once properties on the streamer harness, with its invariants, three-burst pulses every 200 cycles, no drain or reset, and the bounds of the small configuration, failed at induction length 24 after about 8 minutes. Its counterexample starts in the middle of a pulse with two complete bursts waiting in the write buffer and two writes waiting for their B, a backlog that the bounds never let build up, and the next attempt is dropped. For an endless run of pulses the deadlines of ``once_induct`` would have to follow the position in the pulse instead of the time since reset. The product bounds are checked only in simulation, where ``jd_stream_once_sva`` checks a run only while the run keeps them.

The time base is proved only for four values of the addend's fraction. The time base's own RTL assertions (among them ``a_addend_held`` and ``a_retry_once``) are not part of its proofs, whose models hold only the harness's assertions, and run only in simulation. Before the fourth property was added, k-induction with every fraction free gave no result in 10 to 13 minutes at depths 8 and 10 with yices and at depth 8 with bitwuzla, and with the top four bits and bit 0 of the fraction free it gave none in about 9 minutes. With every fraction free and the product of count and addend replaced by one invariant for each count value, ``time_base_prove`` gave no result in 11 minutes. Before the restart was added, a bounded run with every fraction free found the counterexample of ``time_base`` at step 70 in 179 s, and no bounded run with every fraction free has been made since. The placement tasks check the PPS and phase countdowns and the reference phase, but not the values loaded at J, the pulse word or ``pps_out_ser_o``. The scheduler's ARMED rule is not part of the harness, and reset is applied only at the start. The failed-write map's queue bound and its watched bit are proved without a depth bound.

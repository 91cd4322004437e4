Control unit design
===================

The control unit is the APB4 slave of the block. It holds every register of the register map, checks shadow configuration sets, writes the four-entry configuration ring at each launch, arms and disarms the scheduler, writes the coefficients of the matched filter and the pulse compressor, counts events and raises the interrupt. It has no state machine that waits on another unit. Every decision is taken in a fixed cycle, and every output is a register or a field of one. The port behaviour and the register map are in the interface specification, and this page describes how the unit reaches them.

Structure
---------

===================  ==================================================================================
Module               Contents
===================  ==================================================================================
jd_control           APB front end, register storage, command pulses, interrupt status and ``irq_o``
jd_ctrl_ring         Configuration ring, APPLY and ARM sequencing, APPLY_STATUS
jd_ctrl_check        Three-stage check pipeline on the shadow set, in both launch modes
jd_ctrl_comp         H coefficient port, H_ADDR and the busy sets of the compressor
jd_ctrl_counters     Twenty-three 32-bit saturating event counters
jd_ctrl_pkg          Register addresses, reset values, writable masks, limits, counter and interrupt indices
===================  ==================================================================================

The plain read-write registers (58 of them) are one array of 32-bit words, described by a table in jd_ctrl_pkg that gives each register's address, writable bits, reset value and whether it belongs to the shadow set. Bits outside the writable mask are never stored, so they read as 0 and cost no flip-flops after synthesis. The shadow set is assembled from this array into a ``cfg_t`` that feeds both the check pipeline and the ring.

APB front end
-------------

Every transfer takes exactly two cycles, a setup cycle and an access cycle, with ``pready_o`` high. In the setup cycle the unit decodes ``paddr_i`` into one-hot hit vectors (one bit per register and per counter), forms the read data with an AND-OR tree and decides PSLVERR and whether a write is allowed. No address compare depends on another, so the decode is a single compare followed by the tree. The read data, PSLVERR and the write decision are registered, so ``pslverr_o`` comes straight from a flip-flop in the access cycle. A write takes effect at the end of the access cycle, using the decision registered in the setup cycle and the data and strobes present in the access cycle.

Counters are the exception on the read side. The setup cycle registers only the one-hot counter select, and in the access cycle ``prdata_o`` is the OR of the registered read data and the selected counter register. This keeps the counters' 32-bit incrementers out of the setup path, and it costs one AND-OR level of 22 inputs between flip-flops and ``prdata_o``.

``pready_o`` is low while the unit is in reset. Because the reset leaves the top through a two-stage synchronizer, an access started in the first cycle after ``rst_ni`` rises sees two wait states (measured by ``make run-regs_top``). While ``pready_o`` is low, the decode is repeated every cycle, so the access completes with the correct data once the unit leaves reset.

Read values follow these rules.

* A counter read returns the counter register in the access cycle, which is the count at the start of that cycle. An increment in the setup cycle is included, and one in the access cycle shows at the next read.
* A read of TIME_SEC_LO returns the seconds of the setup cycle and latches TIME_SEC_HI, TIME_NS and TIME_FRAC from the same cycle. REF_TS_SEC_LO latches the REF_TS registers in the same way.
* STATUS, IRQ_STATUS and the unit status inputs are sampled in the setup cycle.

A CMD write is refused as a whole when any of its command bits is refused (ARM while disabled, armed or arming, STEP while STEP_BUSY is 1). Writes to ADDEND_NS, ADDEND_FRAC, SER_LATENCY and DES_LATENCY are refused under the same armed-or-arming term that refuses a second ARM (``sched_status_i.armed``, the ring's ARM decision and the wait for the scheduler's answer), because the scheduler's countdown and launch lead are derived from them while it is armed. The term is continuous from the ARM's access cycle until the scheduler is disarmed or refuses the arm. The time base raises its busy flag one cycle after it takes a step, so STATUS.STEP_BUSY is the OR of that flag and the unit's own step pulse. Without the pulse term, a second CMD.STEP right behind the first would see STEP_BUSY at 0 in its setup cycle, be answered without PSLVERR and then be ignored by the time base. Command and W1C bits act only in byte lanes whose ``pstrb_i`` bit is set. A counter is cleared by any write, whatever the strobes. A coefficient written through COEF_DATA is taken from ``pwdata_i[15:0]`` whatever the strobes.

The chirp registers add three refusals to the setup decode. A LAUNCH_MODE write is refused while CTRL.ENABLE is 1 or STATUS.IDLE is 0, both as they stand in the setup cycle, so a write right behind the CTRL write that sets ENABLE is refused, and one whose setup cycle is the first cycle with STATUS.IDLE at 1 is taken. DAC_LATENCY joins ADDEND_NS, ADDEND_FRAC, SER_LATENCY and DES_LATENCY under the armed-or-arming term and sets the ARMED bit of WRITE_REFUSAL. It is not one of the registers that LOOP_EN freezes, because the servo does not use it. An H_DATA_Q write is refused while APPLY is pending or while the set in H_ADDR[10] is busy (see `Compressor coefficients`_). LAUNCH_MODE and H_DATA_Q refusals leave WRITE_REFUSAL unchanged. LAUNCH_MODE and DAC_LATENCY leave the unit on ``launch_regs_o`` straight from their registers, so a write takes effect in the cycle after its access cycle.

Check pipeline
--------------

The checks of the register map run all the time on the shadow set, so a verdict is ready when a launch or an ARM needs it. No stage holds more than one carry-propagate add, and the multiplies of the trace-selection check and of the chirp sweep check are each split over two stages. The pipeline also takes LAUNCH_MODE, which selects the chirp-mode window and range checks, so it has the same three stages in both modes and the ARM and APPLY cycles of gate mode are unchanged.

=====  ===================================================================================================
Stage  Work
=====  ===================================================================================================
1      Period against 10,000 ns and ROUND_TRIP_NS, field ranges (with CHIRP_BINS, COMP_BINS, COMP_SHIFT and CHIRP_F0 in chirp mode), window length, WIN_OFFSET + 4·WIN_LENGTH + 4, three 9 x 9 partial products of TRACE_COUNT·TRACE_STRIDE, WIN_LENGTH - TRACE_START, 60·(COMP_BINS + 512) in chirp mode and 0 in gate mode, two 32 x 5 partial products of CHIRP_RATE·CHIRP_BINS, comparison with the newest ring entry for the reinit and hp_reset flags
2      Window extent times 15 (shift and subtract), 16·PERIOD_NS less the stage 1 look-ahead term, sum of the partial products, WIN_LENGTH - TRACE_START + TRACE_STRIDE, 64·CHIRP_F0 + CHIRP_RATE·CHIRP_BINS
3      Window extent against the stage 2 room, product against the selection bound, sweep end against ±64·0x1800_0000 in chirp mode, registered reason bits
=====  ===================================================================================================

In chirp mode the window check is (WIN_OFFSET + 4·(WIN_LENGTH + COMP_BINS + 512) + 4)·15 ≤ 16·PERIOD_NS. Adding the look-ahead to the window sum would put three terms into the stage 1 add, so the unit checks the equivalent 15·(WIN_OFFSET + 4·WIN_LENGTH + 4) ≤ 16·PERIOD_NS - 60·(COMP_BINS + 512) instead. The product 60·(COMP_BINS + 512) is a shift and subtract in stage 1, and COMP_BINS + 512 needs no adder because adding 2^9 to a 10-bit value only inverts bit 9 and carries into bit 10. In gate mode the term is 0, and the comparison is the gate-mode check unchanged. The length rule of the window check (a multiple of 32 from 32 to 131,072) applies in both modes. The sweep check forms CHIRP_RATE times the low and the high five bits of CHIRP_BINS in stage 1 and adds them with 64·CHIRP_F0 in stage 2, in 43 bits, which hold every field value without overflow.

The one-bin margin of the window check costs no adder. It is added by setting bit 0 of WIN_LENGTH in the sum, which is exact for every length that passes the length check, and any other length fails the window check anyway.

The selection check is rewritten as TRACE_COUNT·TRACE_STRIDE < WIN_LENGTH - TRACE_START + TRACE_STRIDE, which holds exactly when TRACE_START + (TRACE_COUNT - 1)·TRACE_STRIDE < WIN_LENGTH for a count of at least 1. This avoids a decrement in front of the multiply, so the partial products are formed in stage 1 and summed in stage 2, and stage 3 holds only the compare. The high-by-high partial product is not formed. When it would be 2 or more, the product is at least 2^19 and exceeds any bound, so the set fails. When it is exactly 1, 2^18 is added to the sum.

A settle counter restarts at every shadow write, every LAUNCH_MODE write and every ring write and counts up to 3. The verdict is current once the counter has reached 3. Because shadow writes are refused while APPLY is pending and every APB transfer takes two cycles, the set is stable at least two cycles before any launch that can capture it, and an assertion checks that the verdict is current at every capture.

The checks run only once per APPLY or ARM that uses them, but they cannot be spread over more cycles to share one multiplier or adder. A shadow write in access cycle A - 2, CMD.APPLY in A and a launch in A + 1 is legal, and its verdict is read in A + 2, so the three stages are the most that the register map allows. A longer check would have to delay the APPLY capture or the ARM decision, which are stated in the register map. For the same reason each stage keeps its own partial products and adds.

APPLY at a launch
-----------------

The table gives the cycles around a launch, where L is the cycle in which ``launch_i.valid`` is high and A is the access cycle of the CMD.APPLY write.

=========  ====================================================================================================
Cycle      Action
=========  ====================================================================================================
A          APPLY written. APPLY_PENDING is set from A + 1. The last shadow write completed at A - 2 or earlier.
L          Launch. APPLY_PENDING is sampled here, so an APPLY with A = L waits for the next launch.
L + 1      Decision. With APPLY sampled and no reason bit set, the entry is the shadow set with the reinit and hp_reset flags from the comparison. Otherwise it is a copy of the newest entry with both flags clear. APPLY_PENDING clears, APPLY_STATUS and IRQ APPLIED or REJECTED are written.
L + 2      ``ring_o[idx + 1]`` holds the new entry, ``ring_cur_idx_o`` is idx + 1, and ``irq_o`` follows.
=========  ====================================================================================================

The earliest launch that captures an APPLY is therefore L = A + 1. A CMD.APPLY written at L + 1 sets APPLY_PENDING again and is captured at the next launch. The entry sequence number (``seq``) counts launches. The unit keeps the number of the current entry and the number after it in two registers, so that a launch writes the second into the next entry and an ARM writes the first into the current one without an adder in the ring write path. Only a launch advances them. An ARM that follows launches therefore rewrites the entry that the last launch created with the number that it already holds, and the first pulse after the ARM follows the last launch by exactly one.

Arming
------

CMD.ARM is checked in its setup cycle against ENABLE, STATUS.ARMED and an ARM still in progress. An ARM is in progress from its access cycle until the scheduler answers, which it does ten cycles after ``sched_cmd_o.arm`` by raising ``sched_status_i.armed`` or pulsing ``sched_events_i.arm_refused``. The scheduler ignores a second arm command in that time, so accepting one could rewrite the ring entry that it has already taken with another set. A refusal there answers PSLVERR and sets IRQ ARM_REFUSED with reason 0. An accepted ARM goes through these cycles.

=========  ====================================================================================================
Cycle      Action
=========  ====================================================================================================
A          ARM written.
D          First cycle from A + 1 in which the verdict is current and no launch decision is being taken. It is A + 2 at the latest after a shadow write or a ring write by an earlier ARM. It is later only when a launch that the scheduler let out right behind a disarm falls just before the ARM, because the verdict then waits for that launch's ring write.
D          With no reason bit set, the shadow set is written into ``ring_o[ring_cur_idx_o]`` with reinit and hp_reset set, a pending APPLY is consumed (IRQ APPLIED) and APPLY_STATUS reports the ARM as accepted. Otherwise the ARM is refused with its reason bits and IRQ ARM_REFUSED, and a pending APPLY is rejected with the same bits and IRQ REJECTED. APPLY_PENDING clears either way, unless CMD.APPLY is written in D.
D + 1      ``sched_cmd_o.arm`` is high for one cycle, and the entry is already visible to the scheduler.
=========  ====================================================================================================

When the scheduler answers with ``sched_events_i.arm_refused`` (T0 out of range), APPLY_STATUS reports the ARM as refused with reason 0 and IRQ ARM_REFUSED is set. The ring entry that was written stays in place and is never launched. Clearing ENABLE or CMD.DISARM in the decision cycle drops the arm pulse but not the decision, so the ring entry, APPLY_STATUS and the settled APPLY stay as the decision left them.

The decision settles a pending APPLY whichever way it goes. The APPLY holds the shadow set that the ARM has just checked, because shadow writes are refused while it is pending. If a refused ARM left it pending, the shadow registers would stay locked and every later ARM would be refused on the same set, with no launch to capture the APPLY, so only a reset would free the unit. A CMD.APPLY written in D sets APPLY_PENDING again, because the write has priority over the clear, and it waits for the next launch or the next decision. An ARM refused in its setup cycle never reaches the ring, and CMD.DISARM and an ENABLE clear do not touch APPLY_PENDING.

Configuration ring
------------------

The ring holds four ``ring_entry_t`` registers, all reset to zero, so no entry is valid until the first ARM. ``ring_cur_idx_o`` names the entry of the next pulse to be launched. An ARM writes that entry. A launch of entry idx writes entry idx + 1 and moves ``ring_cur_idx_o`` to it, two cycles after the launch cycle. Entries idx - 1 and older are left in place for the units still working on those pulses. The newest entry's configuration is also kept apart, both for the copy at a launch without APPLY and for the reinit and hp_reset comparison.

==========  =========================================================================================
Field       Value written
==========  =========================================================================================
valid       1
seq         Number of the current entry at an ARM, one more at a launch
reinit      1 at an ARM, or when WIN_OFFSET, WIN_LENGTH, STATE_BASE, NCO_INC or MF_SET differ from the newest entry, and in chirp mode also CHIRP_F0, CHIRP_RATE, CHIRP_BINS, COMP_BINS or COMP_SET
hp_reset    1 at an ARM, or when GAUGE, HP_K or OUT_MODE differ from the newest entry
cfg         Shadow set when applied or armed, otherwise a copy of the newest entry
==========  =========================================================================================

Enable, drain and idle
----------------------

``enable_o`` is CTRL.ENABLE. A write that clears ENABLE, and CMD.DISARM, send ``sched_cmd_o.disarm`` for one cycle in the next cycle.

The idle condition is ENABLE low and the idle outputs of the capture, the pulse compressor, the streamer and the packer all high. In chirp mode the compressor passes each bin on D = 3,328 cycles (CompLatency) after it arrives, so it is usually the last unit to go idle in a drain. In gate mode its idle output is always high. The capture and the streamer can both be idle while the last bins are still in the downconverter, the demodulator and the gauge filter, and the packer opens its trace only when bin 0 reaches it. A 10-bit counter therefore counts consecutive cycles of the idle condition up to ``IdleHoldCycles`` (512, in jd_ctrl_pkg), and STATUS.IDLE is set in the cycle after it gets there. A drain flag is set while ENABLE is high and cleared when STATUS.IDLE rises. The counter restarts in every cycle in which the idle condition fails while ENABLE is high or the drain flag is set. It resets to its full value and is not restarted outside a drain.

Outside a drain, with ENABLE low, STATUS.IDLE is held at 1 whatever the units report. Nothing can be in flight before the first ENABLE after reset or after a completed drain, and the streamer reports busy in the first cycle after reset, which would otherwise make a STATUS read in the first ready cycle return IDLE = 0. IRQ IDLE is set when STATUS.IDLE rises with the drain flag set, so it reports the end of a drain and not the units leaving reset.

Counters and interrupts
-----------------------

Each counter adds one per cycle in which its event strobe is high and stops at 0xFFFFFFFF. CNT_OVERRANGE and IRQ OVERRANGE take the capture's ``ovr_bin`` strobe in gate mode and the compressor's in chirp mode, selected by LAUNCH_MODE, which cannot change while a pulse is in the sample path. CNT_COMP_SAT and IRQ COMP_SAT take the compressor's ``sat_bin`` strobe in both modes, and the compressor never raises it in gate mode. Each has its own incrementer, because the events of different counters can meet in one cycle and a read includes an event of the cycle before it. A write clears it, and an event in the clearing cycle leaves it at 1. IRQ_STATUS is set by its events whatever IRQ_ENABLE holds, and a W1C write in the same cycle as a new event of that bit leaves it set. ``irq_o`` is registered from the next values of IRQ_STATUS and IRQ_ENABLE, so it changes in the same cycle as the registers that it reflects.

Coefficients
------------

A COEF_DATA write sends one ``coef_wr_o`` beat in the next cycle, carrying the set, phase and tap of COEF_ADDR, and then increments COEF_ADDR[8:0], which wraps within the set. STATUS.ACTIVE_MF_SET is the MF_SET of the newest ring entry, which is the next pulse's set. At every launch the unit also latches the MF_SET of the launched entry, which the launch always names. While ENABLE is 1 or STATUS.IDLE is 0, a write into either of these two sets is refused, and so is a write into any set while APPLY is pending. A refused write leaves COEF_ADDR unchanged. The IDLE term covers a drain, where ENABLE is already low but the last launched pulse can still be waiting for its window and its tap load. ENABLE is kept in the rule because STATUS.IDLE falls only in the second cycle after ENABLE is set.

A pulse whose window opens in cycle c_0 loads its taps from c_0 + 48 to c_0 + 60. Its window is at least 64 cycles long and ends no later than the next launch, so the load is over when the next launch frees its set. The latch changes at the end of the launch cycle and the ring two cycles later. In between, the newest entry is still the launched pulse's, and the entry for the pulse after it is either a copy of it or the shadow set of a pending APPLY, which refuses every write. A write decided in any cycle around a launch is therefore checked against every set that a pulse can still load.

Compressor coefficients
-----------------------

H_ADDR and the write port sit in jd_ctrl_comp. H_DATA_I is a plain read-write register that stages the I part. An H_DATA_Q write sends one ``h_wr_o`` beat in the cycle after its access cycle, with the set and address of H_ADDR, the staged I part and ``pwdata_i[17:0]`` as the Q part, and then increments H_ADDR[9:0], which wraps within the set. Like a COEF_DATA write it is taken whatever ``pstrb_i`` holds. A refused write sends nothing and leaves H_ADDR unchanged.

The busy sets mirror the matched-filter rule, with the compressor's own report added. STATUS.ACTIVE_COMP_SET is the COMP_SET of the newest ring entry, which is the next pulse's set. At every launch the unit latches that set as the launched pulse's set. Set s is busy while ENABLE is 1 or STATUS.IDLE is 0 and s is the next pulse's set, the launched pulse's set or a set whose bit of ``comp_busy_i`` is 1. STATUS.COMP_BUSY shows the result, and an H_DATA_Q write into a busy set is refused. The compressor raises ``comp_busy_i[s]`` from the arrival of bin 0 of a pulse on set s until the pulse's last H read, and that bin arrives before the next launch, so the three terms cover a pulse without a gap from the launch that names it to its last read. Once STATUS.IDLE is 1 with ENABLE 0, every set is writable, and the compressor is then empty.

Assertions
----------

The unit carries concurrent assertions on the facts it relies on: every launch names the current entry and that entry is valid, launches are never on consecutive cycles, no launch arrives while an ARM is deciding, the check verdict is current at every APPLY capture, no shadow write happens while APPLY is pending, an ARM decision leaves no APPLY pending unless CMD.APPLY is written in its cycle, no addend or latency write takes effect while the scheduler is armed, every ring entry that is not a copy passed its checks, the current entry holds the current sequence number, ``sched_cmd_o.arm`` is only sent while enabled, the scheduler answers an arm within 16 cycles, an H coefficient is written only into a set that was free in the write's setup cycle, a LAUNCH_MODE write takes effect only when ENABLE was 0 and STATUS.IDLE was 1 in its setup cycle, STATUS.IDLE rises only with a full idle count and only after a cycle with ENABLE low, it is 1 after every cycle with ENABLE low outside a drain, ``irq_o`` equals the OR of enabled status bits, and a counter never decreases except when cleared and holds once saturated.

Verification
------------

Six runs cover the unit in general. ``regs_top`` drives only the ports of jd_top. It compares the C header with the register tables of the interface specification (offset, access type and reset value of every register, and the bit of every interrupt, in both directions) and its trace magic, version and invalid code with the RTL package, reads every register of the C header (through DPI-C) after reset, checks the writable mask and random byte strobes of every read-write register, the refusal of writes to read-only registers, the clearing of counters, the W1C bits and ``irq_o``, APPLY_PENDING with refused shadow and coefficient writes, an ARM that consumes a pending APPLY, an ARM refused by the period check, the coefficient address stepping, PSLVERR on every unmapped word and every misaligned address of the 4 KB space, a read in the first cycle after reset, and a STATUS read whose setup cycle is the first ready cycle after reset, which must return IDLE = 1. ``regs_unit`` runs jd_control alone with the scheduler and the event sources modelled in the bench. It checks every ring entry written by an ARM or a launch, including APPLY in the launch cycle, a launch in the cycle after APPLY with the last shadow write back to back before it, and 120 random sets drawn near every limit and judged by the bench's own reading of the checks. It checks the sequence number of the entry that every launch names, and it re-arms after launches, once after a drain and once after an ARM that the scheduler refuses. Every ARM must leave the number of the current entry unchanged, and the first launch after it must be one above the last launch before it. It also checks that every counter and every interrupt bit has an event source in the bench, every event source against its counter and interrupt bit, the meeting cases on one counter and one interrupt bit, a counter read right behind its clear with events in the clear's access cycle and in both cycles of the read, reads of other registers right behind a counter read, a train of 100,000 events, saturation with an event in the setup cycle of the read, the command pulses, the coefficient port and the time latch. Its scheduler model answers an arm ten cycles after the command and ignores an arm in that time, and its time base model stays busy for 63 cycles after a step, as the timing section of the interface specification gives for the real units. With these it checks a second ARM while the scheduler arms, writes to each of ADDEND_NS, ADDEND_FRAC, SER_LATENCY and DES_LATENCY right behind an ARM, while armed, right behind a DISARM (judged by STATUS.ARMED in the write's setup cycle), after the disarm and during an ARM that the scheduler refuses, two CMD.STEP writes back to back, STEP_BUSY present only in the setup cycle, and busy rising in the access cycle, where the request must be held until the time base is free and then taken once. It measures the cycles from the last busy cycle of each unit, and from an ENABLE clear, to the rise of ``irq_o`` for IRQ IDLE, including a restart by the packer within the hold and one by the capture in the last cycle of the hold. It checks coefficient writes into the sets of the launched and the next pulse across an MF_SET change, with the write's setup cycle in the launch cycle and in the cycle after it, after an ARM, and with ENABLE clear. During a drain that starts right after a launch it checks that both sets are refused, including a write whose setup cycle is the last cycle before STATUS.IDLE rises, and that a write whose setup cycle is the cycle in which IDLE rises is taken. It reads STATUS in each of the first four ready cycles after a reset with all three units reporting busy. It applies the reset set, the same set with one nanosecond less, windows at and around the one-bin margin, and twelve trace selections with large counts and strides around the bound, each with the expected reason bits written into the test. ``regs_top`` checks through the top level that STATUS.IDLE is still 0 twenty cycles before the end of the hold and 1 after it.

Four more runs of the unit bench, selected with ``+test``, cover the chirp registers and rules. ``regs_unit_chirp_regs`` checks the reset values of the new registers and VERSION, the writable bits of the chirp shadow registers, their capture by an ARM and by APPLY (all together and each alone, so that a swapped field shows), their refusal while APPLY is pending, and ``launch_regs_o``. It checks LAUNCH_MODE taken while disabled and idle and seen at the port in the cycle after the access cycle, and refused right behind the write that sets ENABLE, while enabled, right behind the ENABLE clear, in a drain held open by the compressor, and in the last setup cycle before STATUS.IDLE rises, while a write whose setup cycle is the cycle in which IDLE rises is taken. It checks DAC_LATENCY taken while disarmed with and without LOOP_EN, and refused right behind an ARM, while armed, under LOOP_EN while armed (ARMED bit only), right behind a DISARM (judged by STATUS.ARMED in the setup cycle) and during an ARM that the scheduler refuses. It checks the H port beat by beat: the beat only in the cycle after the access cycle, the set, the address, the sign of both parts, bits above 17 and the strobes ignored, the wrap within each set, the refusal while APPLY is pending with H_ADDR kept, and all 1,024 coefficients of set 1. ``regs_unit_chirp_checks`` measures the cycles from the access cycle of CMD.ARM to ``sched_cmd_o.arm`` in both modes, with the verdict settled, right behind a shadow write and right behind a mode change. It applies every chirp check at and one step past each limit (CHIRP_BINS and COMP_BINS at 0, 15, 16, 512, 513 and 1,023, COMP_SHIFT at 0, 10, 15, 16 and 31, CHIRP_F0 at ±0x1800_0000 and one beyond, sweep ends on ±64·0x1800_0000 and one rate step past from four starts, the chirp window on the period and one sample over for COMP_BINS of 16, 64, 511 and 512), all reasons at once, the reset set in both modes, two ARMs refused by chirp checks, and the same out-of-range chirp fields accepted in gate mode. It checks the reinit flag for a change of each chirp field in both modes, and 160 random chirp sets near the limits against the bench's reading of the checks. ``regs_unit_comp_sets`` runs the set rule in each mode: every set free while disabled and idle whatever ``comp_busy_i`` holds, the next pulse's set after an ARM, a COMP_SET change at launch n with the old set held by the launched pulse and then by ``comp_busy_i`` after launch n + 1, ``comp_busy_i`` falling in the access cycle of a write (refused) and rising in it (taken), a write whose setup cycle is a launch cycle, a drain with a pulse in flight, the setup cycles just before and at the rise of STATUS.IDLE, and a re-arm on the other set, after which the previous run's last pulse holds its set until the first launch. It also measures the idle hold from the compressor's ``idle_o``, with a restart in the last cycle of the hold. ``regs_unit_comp_counters`` checks CNT_OVERRANGE and IRQ OVERRANGE from the capture in gate mode and from the compressor in chirp mode with the other source ignored, CNT_COMP_SAT and IRQ COMP_SAT, ``irq_o`` through bit 27 of IRQ_ENABLE, a W1C and a clear that meet a new clamp, and saturation from a preset count.

Two runs cover how an ARM settles a pending APPLY. ``regs_unit_apply_arm`` places the ARM's decision cycle D against its access cycle A (A + 1 with nothing close ahead, A + 2 right behind a shadow write or three cycles behind a launch) and puts a shadow write, a STATUS read, a W1C of REJECTED and ARM_REFUSED or a CMD.APPLY in each cycle from A + 1 to A + 13. Both events must fall in D and show on ``irq_o`` from D + 1, a shadow write set up in D must be refused and one set up in D + 1 taken, and an APPLY written in D or later must stay pending. ``regs_apply_lock`` plays the lock at the ports of jd_top for each failing check (period, window, trace selection and gauge), while disarmed, while armed with a DISARM before the first launch, and with ENABLE cleared. ARMs refused in their setup cycle, DISARM and the ENABLE clear must leave APPLY_PENDING set, the first ARM decided on the checks must reject the APPLY with the same reason bits in both fields, and the corrected set must then be taken, armed and launched.

=======================  ======================================  ==================================================================
Run                      Command                                 Result
=======================  ======================================  ==================================================================
regs_top                 ``make run-regs_top``                   PASS, 4,321 checks, two wait states on the first access after reset
regs_unit                ``make run-regs_unit``                  PASS, 9,650 checks, 22 random sets accepted and 98 rejected
regs_unit_chirp_regs     ``make run-regs_unit_chirp_regs``       PASS, 10,453 checks
regs_unit_chirp_checks   ``make run-regs_unit_chirp_checks``     PASS, 15,294 checks, 68 random chirp sets accepted and 92 rejected
regs_unit_comp_sets      ``make run-regs_unit_comp_sets``        PASS, 1,510 checks
regs_unit_comp_counters  ``make run-regs_unit_comp_counters``    PASS, 106 checks
regs_unit_apply_arm      ``make run-regs_unit_apply_arm``        PASS, 2,894 checks
regs_apply_lock          ``make run-regs_apply_lock``            PASS, 633 checks, one launch and one gate after each corrected ARM
=======================  ======================================  ==================================================================

Counter saturation is reached by forcing a count of 0xFFFFFFF0 in the unit bench, because a train of 2^32 events does not fit in a test run. The register run at the top level checks the counters for their reset value and clearing, and the top-level runs ``top_counters`` and ``top_irq`` raise the events with traffic and compare every count with the reference model.

Known issues
------------

* Because of the reset synchronizer, the first access after ``rst_ni`` rises sees two wait states, and the register map states zero wait states without that exception.
* An ARM refused for ENABLE, STATUS.ARMED or the scheduler's T0 range reports reason 0, because the register map defines reason bits for the four checks only.
* The idle hold of 512 cycles rests on the sample path from the capture to the packer being shorter than that. No test measures that latency against the hold yet.
* The timing of the one-hot read decode, of the counter read in the access cycle and of the check pipeline has not been measured by ``make synth`` yet. The counter read leaves one AND-OR level between the counter flip-flops and ``prdata_o``, which the output delay of the APB port must absorb.
* The chirp terms of the check pipeline have not been measured by ``make synth`` either. The widest are the two 32 x 5 partial products in stage 1 and the three-operand 43-bit sum of the sweep end in stage 2, which is wider than the one 32-bit carry-propagate add that a stage is meant to hold.
* The register map does not say how H_DATA_Q treats ``pstrb_i``. The unit takes the Q part whatever the strobes hold, as for COEF_DATA, and ``regs_unit_chirp_regs`` checks that.
* The register map says that the reset values of the shadow set pass every check, which holds in gate mode only. In chirp mode the reset window of 131,072 bins with its look-ahead and hop needs a period of at least 493,684 ns, so the reset set fails the window check (``regs_unit_chirp_checks`` checks both).
* jd_control.sv holds about 640 lines of code without comments and blank lines, a little past the 600 lines at which a module is split.

Pulse compressor design
=======================

The pulse compressor sits between the downconverter and the phase demodulator and correlates both channels of every chirp-mode pulse with the reference of its H set by overlap-save fast correlation. The whole unit runs on a fixed schedule counted from the cycle t_0 in which a pulse's bin 0 arrives on ``dc_i``. Every block, engine sample, memory access and output bin of the pulse takes place a fixed number of cycles after t_0, so nothing in the unit waits, stalls or arbitrates, and every bin leaves exactly D = 3,328 cycles (``CompLatency``) after it arrived. The interface specification (chirped launch and pulse compression section) gives the arithmetic and the timing at the ports. This page explains how the unit is built.

Structure
---------

====================  ===================================================================================
Module                Contents
====================  ===================================================================================
jd_pulse_compress     Enable, cycle counter, the four FFT engines, the block queue, gate-mode bypass, assertions
jd_pc_blocks          Input staging, input block memory, feed sequencer of the forward engines
jd_pc_queue           Small flop queue, used for the block settings and for the pulse events
jd_pc_hmem            The two H sets, one macro each, write port and registered read
jd_pc_spec            H addressing, X delay, both spectral products, settings per block, last H read
jd_pc_product         X·H of one channel, scale by 2^-(S + 10), round half up to 12 fraction bits
jd_pc_outbuf          Rounding of the inverse outputs, pairing, output buffer macro, registered read
jd_pc_round           Round half to even and symmetric 15-bit clamp of one part
jd_pc_flags           Overrange and unsettled window flags, flag ring
jd_pc_events          Pulse event queue, output sequencer, busy counts per set, idle
jd_pc_output          Lane select, zeroing, flags and events, output register
jd_pc_sched_pkg       Schedule constants, memory shapes and the unit's internal types
====================  ===================================================================================

The FFT engines (``jd_pc_fft``) are described on their own page.

Schedule
--------

A pulse has the input bins 0 to W + C - 2, and bin n arrives in cycle t_0 + 2n. Block k covers bins 512k to 512k + 1,023, and blocks are formed for k = 0 to floor((W - 1)/512). Block k is fed to the forward engines in the 1,024 cycles from t_0 + 1,031 + 1,024k, one element per cycle, so the blocks of one pulse follow each other without a gap. The feed starts as late as the second half of the block needs. The last word of that half is written in cycle t_0 + 1,024k + 2,047 and read in the next cycle. The window rule of the specification keeps the bin 0 of the next pulse at least 2·(W + C - 1 + 512) cycles after t_0, so the next pulse's feed never starts before this one's has ended.

The table gives the cycle of each step for element m (0 to 1,023) of block k, counted from t_0 + 1,024k.

==============================================  ============================
Step                                            Cycle
==============================================  ============================
Input bin 512k + m arrives on ``dc_i``          2m
Its word is written (bin of lane 3 or eop)      2m + 1
Feed sequencer issues element m                 1,028 + m
Input word read (m a multiple of 4)             1,028 + m
Element m enters the forward engines            1,031 + m
Forward output element a = m, H read of a       2,085 + m
Operands of the spectral product                2,087 + m
Z enters the inverse engines                    2,093 + m
Inverse output element m                        3,156 + m
Rounded 15-bit result of element m              3,159 + m
Pair of elements m - 1 and m written (m odd)    3,160 + m
Output buffer and flag reads of bin 512k + m    3,324 + 2m
Bin 512k + m on ``pc_o``                        3,328 + 2m
==============================================  ============================

The forward latency of 1,054 cycles and the inverse latency of 1,063 come from ``jd_pc_pkg``, and every other figure follows from them and from the stage counts in ``jd_pc_sched_pkg``. The two latencies add up to an odd number, so one register is placed after the rounding to keep the output buffer's writes off its read parity. For bin b = 0 the budget is 1,031 cycles to the engine input, 1,054 in the forward engine, 8 in the H read and the spectral product, 1,063 in the inverse engine, 3 in the rounding, 1 in the parity register, 164 in the output buffer and 4 in the read and output registers, which add up to D. Bin 512k + m waits 164 + m cycles in the output buffer, because the inverse engine gives a block's outputs at one per cycle and the output takes one per slot. If the engine latencies change, the parity register is kept or dropped as the sum needs, and elaboration fails if the output buffer can no longer hold a hop.

All time stamps use a 12-bit cycle counter, because no wait in the unit exceeds D. The counter runs whenever the unit is enabled (see Enable).

Memories
--------

Every memory is a one-port macro behind ``jd_ram_sp``. Bin slots have a fixed parity, so the input, output and flag memories are written on one parity and read on the other, and no access is ever delayed. An H set is written only while no pulse reads it.

============  =============  ==========================================================================
Memory        Macro          Use
============  =============  ==========================================================================
Input blocks  1 × 256x256    1,024 bins of both channels, four bins of 60 bits per word
H set 0, 1    2 × 2048x39    1,024 coefficients of 36 bits each, the lower half of the macro
Output        1 × 256x128    512 rounded bins of both channels with their clamp bit, two bins per word
Flag ring     1 × 256x64     Window flags of the last 2,048 input slots, 32 slots of two bits per word
============  =============  ==========================================================================

The input memory is addressed by arrival slot. Bin 0 of a pulse is placed at the first address of lane 0 at or after the current slot (half the cycle count), and bin n at that address plus n, so every four bins of a pulse share a word and every read of the feed takes one aligned word per four elements. Because the address follows the arrival time, an address is written again only after at least 2,042 cycles, while a bin is read for the last time at most 1,028 cycles after it was written. The four bins of a word are collected in a staging register and written together, and the last word of a pulse is written at its eop. Elements past bin W + C - 2 are fed as zero.

The output buffer is addressed by m/2, so block k + 1 writes a word 351 cycles or more after block k has read it. The flag ring is addressed by arrival slot and collects 32 slots in a staging register, which is written like an input word after its last slot or the pulse's eop. Two pulses never share a word, so the slots that no bin filled are never read. An entry is read at most 3,293 cycles after its bin arrived, and its word is written again 4,034 cycles or more after that.

The H sets hold 36 of the 39 bits in the lower 1,024 words of their macros, which is the smallest shape that reads one coefficient per cycle. Each set has its own macro, so a write to one set never waits for a read of the other.

Spectral product
----------------

Each part of X is split into a signed upper half and an unsigned lower half of 16 bits, so each channel uses eight 17 by 18-bit multipliers (the carry-save stage ``jd_dc_mul_csa`` that ``jd_dc_mul`` also uses, and a final add, two stages each) instead of four of 32 by 18 bits. The halves are summed with their signs in one stage and joined in the next, with one add of 36 bits per stage. The exact product of 50 bits is then shifted right by S + 3, keeping the floor, and the last stage adds one and drops the lowest bit, which rounds half up to the 12 fraction bits of Z. X carries 6 fraction bits and Z 12, so the scale of 2^-(S + 10) is a shift by S + 4. The rounding stage increments a 37-bit word, which is a shorter carry path than an add of two 37-bit words. Assertions check that the shifted product fits 37 bits and that Z fits 36.

The settings of a block (set, shift and whether it is the pulse's last block) are pushed into a four-entry queue when its feed starts and taken when its first element leaves the forward engine. At most two blocks are in the forward engine at once.

Output
------

The inverse outputs are rounded (ties to even) and clamped to 15 bits before the output buffer, with one clamp bit per bin, so a bin takes 61 bits in the buffer instead of 184. Only outputs 0 to 511 of each block are written, and only bins 0 to W - 1 are read.

The output sequencer starts a pulse when its entry at the head of the event queue is 3,323 cycles old and then issues one bin every second cycle up to bin W - 1. Each event holds the cycle of bin 0, the ring index, W and C, so the blocks and outputs of two pulses can be in the unit at once without mixing their settings. The queue has four entries, which covers the pulses that can arrive within D at the shortest spacing the window rule allows.

Flags
~~~~~

The flags are decided at the input. For each flag the unit counts down the C - 1 bins after the latest flagged bin, so bin n carries the OR of the flags of bins n - C + 1 to n, which is the flag that output bin n - C + 1 needs. The two flags of every input bin are kept in the flag ring at the bin's arrival slot, and output bin b reads the entry of input bin b + C - 1. A bin whose unsettled flag is set is output as zero, and its overrange flag is the OR of the input flags alone, because a zeroed part is never clamped. Every other bin's overrange flag also includes its clamp bit. ``comp_events_o`` pulses with the bin on ``pc_o``.

Sets, busy and idle
-------------------

``comp_busy_o[s]`` comes from a count per set that rises when a pulse using set s has its bin 0 on ``dc_i`` and falls at that pulse's last H read, the read of element 1,023 of its last block. The bit is also set combinationally in the cycle of bin 0 itself, so it is 1 from that cycle on. The H memory has no reset and is never read outside a block of a pulse. A write meets a read of the same set only if the control breaks its set rule. The read then wins, the write is lost, and an assertion fails.

``idle_o`` comes from a count of pulses from bin 0 in to bin W - 1 out, so it falls in the cycle after bin 0 arrives and rises in the cycle after the last output bin. The inverse engines still hold the discarded outputs 512 to 1,023 of the last block then, which belong to no bin.

Gate mode
---------

In gate mode ``pc_o`` is ``dc_i`` through a multiplexer, ``comp_busy_o`` and ``comp_events_o`` are 0 and ``idle_o`` is 1. The input stages ignore ``dc_i``, so no pulse enters the unit. In chirp mode every output comes from a register except the bin-0 term of ``comp_busy_o``.

Enable
------

The unit holds still outside chirp mode through a synchronous clock enable, not a clock gate. A clock enable keeps the block on one clock, so clock tree synthesis, the Yosys elaboration check and the gate-level simulations, which take their cell functions from the liberty files, need no clock-gate cell or model. It removes the data toggling of the unit's registers and macros but not the clock power of its flops. A clock gate behind a project wrapper can add that later without changing the schedule.

The enable ``en_q`` takes the launch mode at the end of every even cycle, and it is set in reset. The cycle parity comes from the capture's free-running slot bit on ``odd_cycle_i``, so that no register of the compressor toggles while it is held. The enable stays set while the inverse engines still give the discarded half of the last block, because ``idle_o`` rises before that half has left, and the unit must not stop with a block in its engines. The unit therefore stops only for an even number of cycles, and the low bit of the cycle counter always equals ``odd_cycle_i`` while it runs. ``en_q`` changes only at a mode change, so in gate mode no register of the unit changes. The table gives what holds each part of the unit.

====================================  ==============================================================================
Part                                  Held by
====================================  ==============================================================================
Cycle counter                         ``en_q``
Spectral product, H read side         ``en_q`` on every register, and on the chip enables of the H macros' reads
Output buffer, rounding, output       ``en_q`` on every register and on the output buffer's chip enable
Block former, flags, event queue      Nothing of their own. They change state only on a chirp-mode input bin or for a pulse in flight, and their memories are accessed only then.
FFT engines                           Their own run signal, high from a block's first sample until its last output has left (the engine's latency after its last sample)
H writes                              Never held, so that software can load H in gate mode
====================================  ==============================================================================

The engines also hold between pulses in chirp mode. Every output of a block depends only on the block's own samples (see Block framing on the FFT engines' page), so holding an empty engine changes no output, and the delay lines' contents at a restart are don't-care. In simulation the multipliers' partial-product reduction, the butterfly adds and the merges are computed in the enabled branch of the registers that take them, so a held unit costs Verilator almost nothing.

Reset
-----

Reset clears every counter, queue, sequencer and valid bit, and with them every pulse in flight. The engines clear their own valid bits. The memories keep their contents, which no later pulse reads before writing.

Assertions
----------

The unit checks these properties in every simulation that contains it, the compressor testbench and the top-level runs included:

* bins arrive no closer than two cycles and each bin n of a pulse arrives in cycle t_0 + 2n,
* a new pulse arrives only after the previous pulse's feed has started, and a feed starts only after the previous one has ended,
* no memory is read and written in the same cycle, and no H write meets a read of its set,
* every output pair is read exactly as many cycles after its write as the schedule gives, which catches a buffer overflow or underflow,
* every output bin leaves exactly D cycles after its input bin arrived, and only for a pulse that arrived,
* the block and event queues never overflow or underflow, and the busy and pulse counts never wrap,
* the shift stays in range and no scaled product or Z word leaves its width,
* both channels' engines stay in lockstep,
* in gate mode the outputs are the bypass values,
* no register of a held unit, engine, stage, rotation or multiplier changes, no memory is accessed while its part is held, and the unit stops only while idle, takes no bin while stopped and keeps the cycle parity,
* no engine stage starts a block's outputs before its delay line has filled once since the engine started.

``dv/sva/jd_pc_sva.sv``, which the compressor and top-level benches bind to ``jd_pulse_compress``, adds the converse of the latency check: every input bin up to W - 1 leaves D cycles later with its bin number, ring index, ``sop`` and ``eop``, and no bin leaves that did not arrive D cycles earlier, once the unit has been in chirp mode for D cycles since its reset.

Formal proofs
-------------

``dv/formal/compress.sby`` proves the output buffer, the latency and the event queue with SymbiYosys on the RTL built at a shorter transform. Defining ``JD_COMP_LENGTH`` sets ``CompLength`` in ``jd_pkg``, and every memory shape, width and schedule constant of the unit follows from it and from the engines' latencies. Without the define the netlist is that of 1,024 points. The specification gives D only for 1,024 points, so ``jd_pc_sched_pkg`` places the first output read of a shorter transform in the cycle after the first pair is written (``UnitLatency``), which leaves the buffer no slack on the read side.

=========  ====  =========  =======  ===============  ===========  ====
Points     Hop   FeedStart  Forward  Inverse          First write  D
=========  ====  =========  =======  ===============  ===========  ====
1,024      512   1,028      1,054    1,063            3,161        3,328
64         32    68         80       85               249          254
16         8     20         25       28               89           94
=========  ====  =========  =======  ===============  ===========  ====

The harness (``jd_pc_formal``) drives the unit in chirp mode from its reset on, as the capture does. A pulse has W + C - 1 input bins, one every second cycle, with ``sop`` on bin 0, ``eop`` on the last look-ahead bin and the bin number modulo 2^17. Its bin 0 comes no earlier than 2·(W + C - 1 + hop) cycles after the previous pulse's bin 0, which is the window rule of the specification with the hop of the shorter transform. W is any length from 1 to 131,072, which includes the multiples of 32 that the registers allow, and C lies from 16 to the hop (16 at 16 points), as 512 is the hop at 1,024 points. Every ring entry holds the same W, C, set and shift, which the unit reads only in the cycle of bin 0. Samples, overrange and unsettled flags are free, and no H coefficient is written. The properties look only at headers, strobes and addresses, so Yosys drops every register outside their cone, among them the engines' data words and every memory. What is left are the engines' framing counters and the control of the block former, the H read, the output buffer, the event queue and the output stage, all exactly as in the RTL. The unit's own concurrent assertions are not read, because ``read_slang`` takes only immediate ones, and the harness states each property again.

=====================  ======  =================================================================
Task                   Points  Properties
=====================  ======  =================================================================
``pc_latency``         16      Every input bin up to W - 1 leaves exactly D cycles later with its bin number, ring index, ``sop`` and ``eop``, and no other bin leaves. A reference queue in the harness holds the pulses in flight.
``pc_queue``           64      The event queue never overflows or underflows, every pulse starts when its entry is D - 5 cycles old, and the sequencer is idle when it starts one.
``pc_buffer``          16      Every read of a watched buffer address, free but fixed for the trace, comes exactly as long after the last write of that address as the schedule gives (D - 4 - first write + 2·address), and no read meets a write. The block queue never overflows or underflows, a pulse arrives only while no other pulse waits for its feed, and a feed starts only when the previous one has ended.
``pc_latency_prove``   64      The properties of ``pc_latency`` and ``pc_queue`` by k-induction, with invariants
=====================  ======  =================================================================

The three proofs are bounded, with the depths, results and times that the formal section of the verification chapter lists. abc bmc3 slows to tens of seconds per step from the first output read on, at either length, so the depths are short. At 16 points ``pc_buffer`` covers every read of a pulse of two blocks whose bin 0 arrives by step 11, with the second block writing over the pairs that the first has read, but no read of a second pulse. ``pc_latency`` covers the first six output bins of a pulse whose bin 0 arrives at the first step after reset, and that no bin leaves at any other time up to its depth. At 64 points up to three pulses wait in the event queue at once, as at 1,024 points, and ``pc_queue`` covers the queue up to the first start. At 16 points the queue never holds more than two.

``pc_latency_prove`` holds the unbounded attempt and is run only by name. Its invariants tie the capture model's state to the age of the last bin 0, give the reference queue's ages, spacings and settings, and match the unit's cycle count, each event queue entry, the sequencer's bin and phase and every stage of the output pipeline to the pulse at the head of the reference queue. Its base case passes, but yices gave no answer to the induction step, and abc pdr on the same harness kept adding frames without closing. The output buffer's write times come from the engines' framing counters, for which no invariants were written.

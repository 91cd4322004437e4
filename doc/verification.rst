Verification
============

The block has one transaction-level reference model in real arithmetic, written from the interface specification by engineers who did not read the RTL. Its scoreboard compares every trace, header and trailer at the top level. The phase demodulator, the state streamer, the control unit, the PPS servo with the time base, the pulse compressor and its FFT engines also have testbenches of their own, because their corner cases are hard to reach from the ports or need long runs. Everything else is tested at the top level. Every test is self-checking, runs on a fixed seed from a random initial state (``+verilator+rand+reset+2``) with assertions enabled, and ends with ``TEST PASSED`` or ``TEST FAILED``. ``make test`` runs them all and prints one line per run and a closing count. Every bench starts with its reset high and drops it before the first clock edge. A reset that is low from time 0 has no falling edge, so Verilator would keep the random initial state of the flops until that clock edge, where the assertions see it.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Testbench
     - Contents
   * - ``tb_top``
     - The top-level environment: backscatter synthesizer, converter model with test patterns, AXI4 memory model with random latency, write stalls, error injection, a protocol checker and an out-of-area check, AXI4-Stream sink with random TREADY and a frame parser, APB4 driver, serializer and deserializer models with non-zero latencies, the reference model and the scoreboard. The servo lock tests drive the reference port from the timing plant of ``tb_servo`` instead, with the DAC pins decoded into its VCXO frequency.
   * - ``tb_timing``
     - Timing and control at the top level: serializer decoders with a programmable latency at the plant's pins, a reference PPS source through a deserializer model, a DAC frame decoder, a simple AXI4 memory, a frame counter on the trace stream, and a time model calibrated from the TIME registers.
   * - ``tb_regs``
     - The register map through the top-level ports, using the C register header through DPI-C so that the header is checked against the RTL.
   * - ``tb_regs_unit``
     - The control unit alone with its neighbours modelled, for the APPLY, arming, ring and counter cases that need exact event timing.
   * - ``tb_demod``
     - The phase demodulator alone against a real-arithmetic model.
   * - ``tb_streamer``
     - The state streamer alone with an AXI4 memory model and a record scoreboard.
   * - ``tb_servo``
     - The PPS servo with the time base and the pulse scheduler, and the timing plant: a VCXO with a DAC receiver, initial offset, tuning slope and random walk, a reference PPS source through a deserializer model with 234 ps bins and a latency, and a serializer at the output PPS. A transaction-level servo model from the specification predicts the timestamps, steps, DAC words, flags and events.
   * - ``tb_gauge``
     - The gauge filter and trace packer at the top level, reusing the ``tb_top`` environment, with a bit-exact gauge model fed from the records that the block reads and writes.
   * - ``tb_compress``
     - The pulse compressor alone, driven with input bins, H sets and launch modes directly, because its block boundaries, set switches, clamps, unsettled spans and resets are hard to place from the ports. Every output part is compared with the float64 compressor model (``jd_comp_model``) within 0.5625 LSB, together with the output framing, the overrange and clamp flags of each bin, ``comp_busy_o`` and ``idle_o``. Each run exports its stimulus and outputs, and ``check_compress.py`` then correlates every pulse directly in NumPy, rebuilds each H from its reference by the loading rule and compares the testbench model with its own result.
   * - ``tb_pc_fft``
     - The forward and inverse FFT engines of the compressor alone, at 1,024 points and at 64 points (the reduced layout), because their rounding and word growth are checked more closely on single blocks than through the compressor's output. Every output block is compared with the exact transform of its input within an error bound, with its framing. ``check_fft.py`` then checks every exported output against a bit-exact model, the input range, the latency and the error bound.

The benches ``tb_top``, ``tb_gauge``, ``tb_timing`` and ``tb_regs`` and the gate-level reset check place ``jd_top`` through one harness, the include file ``tb_harness.svh`` in ``dv/harness``. It declares the signals of every port, ties PPROT to 0 and carries the AXI4 and AXI4-Stream ports as the packed request, response and stream structs of the design package, so that a bench drives each of these buses as one signal. The bench that includes it must declare ``clk`` and ``rst_n`` and import the design package. The design is the bench's instance ``u_dut``, and a test that reaches an internal net names it through ``u_dut``.

Runs
----

The runs and what each one checks are listed below. A run marked as a known issue is reported by ``make test`` but does not fail it, and the README lists it with its reason. Only the test's own failed check counts as the known issue. A time-out, a crash, an assertion or a missing binary fails the run as it would any other.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Checks
   * - ``top_smoke``
     - Register access straight after reset: ID, version and status values, an interrupt enable written and read back, PSLVERR on a write to a read-only register.
   * - ``top_e2e``
     - Pulses of a few thousand bins from ADC samples through the AXI memory to the trace stream with the free-running time base: every sample, header field, trailer count, written record, launch edge and PPS edge against the reference model.
   * - ``top_phase``
     - Phase steps against float64 on the same ADC samples, bins above the fading threshold, with the NumPy and SciPy check ``check_phase.py`` on the exported stimulus. It prints the RMS and peak error against the 1 mrad and 4 mrad targets.
   * - ``top_throughput``
     - Four full 131,072-bin pulses after the reinitialized first pulse, read latency uniform from 200 ns to 1.5 us, write channel stalled on 30 % of cycles: zero streamer-invalidated bins in every trailer.
   * - ``top_throughput_ideal``
     - An ideal memory with L = 1: gauge-edge bins are counted as other invalid, never as streamer-invalidated.
   * - ``top_dr1``
     - 10 us period with strain tones: the recovered tone against the injected one and each trace's bin-0 delay after its launch edge.
   * - ``top_dr2_l8``, ``top_dr2_l64``, ``gauge_dr2``
     - A latency burst next to a strain tone with L = 8 and 64, and faded bins: every unflagged output equals the run without the burst.
   * - ``gauge_dr2_hp``
     - The ``gauge_dr2`` bursts and fades with the high-pass on (k = 4, y output) over 26 pulses. A good bin with a late or faded partner gives the invalid code and writes y0 back. Every written y and sample matches the gauge model with y carried from pulse to pulse by the model instead of read from memory, through the 2^k pulses after the last burst. Where that model expects the same value in both runs, the output equals the run without the bursts.
   * - ``top_dr6``
     - Reset in mid-traffic with the partner models reset, drain then reset, an APB access in the first cycle after reset.
   * - ``top_reenable``, ``top_reenable_long``, ``top_reenable_chirp``
     - ENABLE cleared and set again, and ARM, while the last launched pulse waits for its window or, in chirp mode, for the compressor (gate mode at 256 and 2,048 bins with ENABLE cleared at launch + 22, set at + 124 and ARM at + 132, chirp mode at 2,048 bins with + 1,000, + 3,000 and + 3,008). The waiting pulse's trace and records against the model with every bin valid, every burst of every launched pulse read once and written once, no read of the waiting pulse while ENABLE is low, the first pulse of the new arming reinitialized, and every streamer counter at 0.
   * - ``top_reenable_refused``, ``top_reenable_refused_chirp``
     - The same drain and ARM at 2,048 bins with T0 so close behind the waiting pulse that the capture refuses the first launch of the new arming (gate mode at 12 us with ARM at launch + 132 and T0 4,485 ns ahead, chirp mode at 16 us, where only the look-ahead and hop margin refuse it). The refusal is checked through the reference model, CNT_WIN_OVERLAP and IRQ WIN_OVERLAP, the pulse after it must have no valid bin, the next four pulses must have 0 invalid bins and match the model, and every pulse but the one after the refusal must have its first read before its own launch.
   * - ``top_refused_unwritten``, ``top_refused_unwritten_chirp``
     - Three pulses at 2,048 bins from STATE_BASE 0x0010_0000 (gate mode at 12 us, chirp mode at 16 us), then CMD.DISARM at launch + 22 of the third, STATE_BASE_LO 0x0083_E000 (an area no pulse has written) at + 34 and CMD.ARM at + 76 with T0 4,485 ns (gate) or 8,722 ns (chirp) ahead, so that the capture refuses the first launch of the new arming. The memory model fills unwritten beats at random, and the run requires at least one record read for the pulse after the refusal to carry that pulse's expected tag. The refusal is checked as in ``top_reenable_refused``. The pulse after it must have all 2,048 bins streamer-invalidated, no valid sample and no record written as a hit, and the sum of CNT_LATE, CNT_SKIPPED, CNT_STALE and CNT_RERR_BIN must equal the model's count. Every later trace, launch edge and written record is compared with the model, and every burst must be read and written once in the area of its own arming.
   * - ``top_gauge``, ``gauge``
     - Gauge lengths 1, 2, 255 and 256, every output mode and averaging length, shifts, high-pass settings, the DR-2 invalid rules.
   * - ``strain_saturation``
     - Strain rate with the high-pass bypassed and y held at its limit: every output equals the step.
   * - ``top_hostbp``, ``hostbp``
     - Host backpressure that overflows the FIFO in a trace and a stall across whole traces: framing, owed samples, skipped traces and counters.
   * - ``dr8_k10``, ``dr8_k16``
     - A high-pass impulse and 2,000 quiet pulses at k = 10 and 16 within the 2^(k-9) dead band, cross-checked with ``scipy.signal.lfilter`` by ``check_highpass.py``. ``dr8_k10_long`` and ``dr8_k16_long`` run the full 10^4 pulses by name only.
   * - ``top_corners``
     - A bin faded to zero in both polarizations and a latency burst longer than the prefetch.
   * - ``streamer_*``
     - The streamer alone: order and exactly-once over random pulses, latency bursts, DR-3, DR-12, superseded writes, R errors, reinitialized pulses, drain, reset in mid-traffic, write data before the address, throughput over four full pulses, random stress, the cases found by the protocol models, reads whose failed-write bit arrives in the cycle that their first record is classified (``streamer_map_deadline``), and ENABLE set again while a launched pulse waits for its requests (``streamer_reenable_*``). In the last the waiting pulse's read-ahead is whole, stopped by the full prefetch or cut by a drain of 32 cycles, and ENABLE rises before its first request or 1,040 bins into it. Every burst must be read once, every bin must get the status that the table gives, and every record must be written once. The waiting pulse is launched, with the entry after it in the ring, before the drain. In four of these runs the entry after it is rewritten as reinitialized 8 cycles after ENABLE rises, as the ARM does, and that pulse must be REINIT in full. The other two rewrite the waiting pulse's own entry, during the drain and 8 cycles after ENABLE rises, and no read of that pulse may follow the rewrite. The successor of a rewritten entry is written at that pulse's launch, as the control does, and these runs check that order. ``streamer_reenable_refused`` then writes the successor as a refused launch does and never asks for that pulse. From the second pulse after it on, every read must be raised before the pulse's own launch and every bin must be HIT, and no AR may address the state area from before the drain. ``streamer_reenable_reinit_early`` launches a reinitialized pulse before the drain and asks for its bin 0 after ENABLE rises but 2,000 cycles before the ARM rewrites the entry after it, and no read of that entry may be issued. Every AR of every streamer run is checked against a second read of one burst for one pulse, and against repeating an address that has had no write attempt since its last read.
   * - ``streamer_refused_tag``, ``streamer_refused_tag_reuse``
     - The refused launch of ``streamer_reenable_refused`` at 1,024 bins, with the pulse after it reading records that carry the tag it expects: every unwritten record of a new state area in the first run, and the records written by the pulse 16 below the refused one in the second. No bin of that pulse may be HIT, every record that arrives for it must be STALE with its stale strobe, and the pulse after it must be HIT in full.
   * - ``converter``
     - Ramp and PRBS checkers lock, count injected errors and raise IRQ TP_ERR; full-scale codes overrange every in-window bin in CNT_OVERRANGE and in the trailer.
   * - ``launch_subbin_step``
     - A forward step of exactly one serializer bin at a period of whole bins: the early grid point is skipped and counted.
   * - ``launch_grid``
     - Every launch edge within one serializer bin before its grid time at the serializer pin, with a serializer latency of 5 bins, at periods of 10,000 ns, 10,001.25 ns (a multiple of 3.75 ns) and 10,000.123 ns; gate widths of 43, 200 and 854 bins; one rising edge per gate; the pulse index.
   * - ``period_change``
     - A shorter period applied in the middle of an interval: the interval after the capturing launch keeps the old period, and the next one uses the new period.
   * - ``launch_steps``
     - Forward steps of 0.6 P, 2.5 P and 0.3 s and backward steps while armed: every launch on the grid, spacing of at least floor(8·P/A) bins, grid index increasing, CNT_LAUNCH_SKIPPED equal to the skipped grid points, and a 2 s step disarming with IRQ STEP_DISARM.
   * - ``launch_fullwindow``
     - Back-to-back full 131,072-bin windows and a 1 ns forward step: the early grid point is skipped and counted.
   * - ``arm_newset``
     - Set A, disable, drain to IDLE, set B with a new state base and period, enable and arm: launch 1 at t0 + P_B and every memory access inside B's state area. The same straight after reset.
   * - ``apply_checks``
     - Each APPLY rejection check with its reason bit and IRQ REJECTED, PSLVERR on a shadow write while APPLY is pending, ARM while armed refused, then a good set applied and every later trace framed with its full length.
   * - ``pps_time``
     - Output PPS edges within one bin before every 100 us boundary at a serializer latency of 6 bins, width kept, exact time steps, steps across the seconds boundary in both directions, and the one-second boundary marked once.
   * - ``ref_dac``
     - Reference timestamps exactly at the deserializer pin with a latency of 7 bins, the glitch filter at widths 3, 7, 8 and 100 bins with GLITCH_MIN 8, and a 24-bit DAC frame with its clock divider.
   * - ``regs_top``, ``regs_unit``
     - Reset values, access types, write masks, PSTRB, PSLVERR on unmapped and misaligned addresses, W1C, counters, the APPLY and ARM pipeline, the ring, and an access in the first cycle after reset. The unit bench also checks the timing rules under a running loop, during a step and while armed, the whole-second step under a running loop, the reasons and address in WRITE_REFUSAL, and that other refusals and taken writes leave it unchanged.
   * - ``regs_apply_lock``, ``regs_unit_apply_arm``
     - A pending APPLY of a set that fails one check (period, window, trace selection, gauge), while disarmed, while armed with a DISARM before the first launch and with ENABLE cleared: ARMs refused in their setup cycle, DISARM and ENABLE clear leave APPLY_PENDING set, the first ARM decided on the checks refuses the ARM and rejects the APPLY with the same reason bits (APPLY_STATUS 0x1212, 0x2222, 0x4242 or 0x8282) and IRQ REJECTED and ARM_REFUSED, then the corrected shadow write is taken, the next ARM accepted and a launch follows at T0. The unit bench places the decision cycle against the ARM's access cycle and checks the events, ``irq_o``, APPLY_PENDING and shadow writes in every cycle around it.
   * - ``demod_random``, ``demod_random_seed2``, ``demod_corners``
     - Phase step and magnitude against real arithmetic, steps of exactly ±π, z = 0, magnitudes at the threshold, wrap of the unwrapped phase, every record status, a reset in mid-traffic.
   * - ``servo_lock_short_max``, ``servo_lock_short_min``, and by name ``servo_lock_max``, ``servo_lock_min``, ``servo_lock_s33``, ``servo_lock_s34``
     - Lock within 30 reference intervals at 1 ms, then output PPS minus reference PPS at the plant's pins below 150 ps RMS and 500 ps peak, over 20 intervals in ``make test`` and over 200 intervals by name, at both ends of the ±2 ppm range and at two drawn offsets.
   * - ``servo_missing``, ``servo_doubled``, ``servo_glitch``, ``servo_outside``
     - A missing, doubled, glitched and out-of-window reference edge, each counted with its interrupt and handled as the specification states, against the servo model.
   * - ``servo_holdover``
     - Reference loss into holdover, drift against the averaged word, the return of the reference and relock.
   * - ``servo_rollover_forward``, ``servo_rollover_backward``, ``servo_ts_carry``
     - The acquisition step next to a seconds rollover, and a timestamp whose correction carries it into the next second.
   * - ``servo_step_launch``, ``servo_toggle``, ``servo_phase_jump``, ``servo_plant``
     - A servo step during pulse windows with every launch on the grid, the loop switched off and on mid-run, a phase jump that makes the servo reacquire, and the plant alone.
   * - ``servo_acq_half``, ``servo_acq_half_neg``
     - The acquisition frequency difference exactly at plus and minus half an interval, at a 2 ns addend, with the DAC word checked against the formula.
   * - ``servo_top_flags``, ``servo_top_lock``
     - At the top level through the closed-loop timing plant with a random offset: the header flags and servo counters through a reference loss at 100 us, and lock within 30 intervals at 1 ms with traces flowing.
   * - ``top_header_flag_edges``
     - The closed loop at 100 us, switched off three times once locked, each time so that LOCKED falls one cycle before, in or one cycle after the launch decision of the next launch, two cycles ahead of its launch word. That trace's header must carry the flags of the decision cycle, and every header of the run is compared with the servo model.
   * - ``top_servo_lock_max``, ``top_servo_lock_min``
     - At the top level with the DAC pins fed back into the timing plant, from +2 and -2 ppm with random-walk drift at 1 ms: lock within 30 intervals, then output PPS minus reference PPS at the plant's pins below 150 ps RMS and 500 ps peak over 20 intervals, with traces flowing. Every trace's header flags, the servo counters after every interval and every DAC frame are compared with the servo model. ``top_servo_lock_max_long`` and ``top_servo_lock_min_long`` measure the same over 200 intervals and are run by name only (``make run-top_servo_lock_max_long``).
   * - ``servo_top_whole_second``
     - The same closed loop at 100 us with software steps of -1 s and then +1 s through CMD.STEP once locked. The -1 s step wraps the seconds below zero. STATUS.LOCKED must stay set, the TIME registers after each step must equal the servo model's time with the step applied at its cycle J (modulo 2^48 s), and every DAC frame, header flag and servo counter must match the servo model, which is told of each step.
   * - ``servo_top_cold_loss``
     - The same closed loop at 100 us, switched on with the first five reference edges missing: STATUS shows HOLDOVER and REF_LOST, CNT_REF_LOSS reads 1, IRQ REF_LOSS is set and the first DAC frame is the held word 0x80000, and the returned reference locks within 30 intervals of the first missing edge. The servo counters after every interval and every DAC frame are compared with the servo model.
   * - ``top_servo_fullscale``
     - The same closed loop at 100 us while the converters are driven with synthesized input near, at and past full scale, changing level every interval, with the unit assertions enabled and overrange reported in the trailers. The pulses launched before lock are checked against the reference model (trace samples, headers and trailers, launch edges and written records), and their launch edges after the loop's time step are taken in the stepped time. They must span the four converter levels. Pulses launched after lock are not compared, because the scoreboard expects the lock flags clear, and a grid point skipped by a forward step would end the comparison there.
   * - ``top_servo_fullscale_phase``
     - The same run with the phase accuracy target checked over the pulses before lock. Known issue, see the README.
   * - ``top_servo_fullscale_phase_rule``
     - The same check with FADE_THRESH at the minimum that the phase demodulator design gives for samples at full scale (Error of the stored samples), 0x0101_2F9B.
   * - ``step_busy_hold``, ``ref_step_edge``, ``step_catchup``, ``armed_latency``, ``launch_residual``
     - A CMD.STEP held until the time base takes it, reference edges placed around a step, a step while the scheduler catches up, latency and addend writes refused while armed and applied when disarmed, and the launch residual on every launch.
   * - ``addend_step_race``
     - An ADDEND_FRAC write set up in R + 3, the cycle in which the reset resynchronization starts, and an ADDEND_NS write with CMD.STEP straight behind it. Both writes are taken and restart the sequence. STEP_BUSY must fall exactly at the J that the restart rule gives (R + 72 for the resynchronization, and two cycles later than on a free time base for the step), and the time in every cycle and through the TIME registers must follow the counting rule with the step at J and never move back.
   * - ``addend_write_phase``, ``addend_write_edge``, ``addend_write_toggle``
     - ADDEND writes with the scheduler disarmed and the loop off: 4.875 to 2.875 ns at T(a) = 19,969.375 ns (REF_INTERVAL 1,000 ns, SER_LATENCY 114), 1.875 to 1.8125 ns at T(a) = 723,940.0625 ns (SER_LATENCY 192, PPS_WIDTH 8), and 1,500 writes toggling between 4.875 and 2.875 ns, 7.0625 and 1.0625 ns and 1.375 and 1.875 ns, placed anywhere in the interval, just before a boundary, just before an edge and with an edge near J. The time, the reference phase and every PPS bin of every cycle are compared with a model of the timing section's counting, phase and placement rules, including the rule from the write to J, and a boundary may be marked twice or not at all only where the lead changes at J. The design's own assertions run too. Every addend of these runs is a multiple of 8·2^-32 ns, so the rounding term e of the placement rule is 0.
   * - ``ref_interval_write``, ``ref_interval_toggle``, ``ref_interval_reset``
     - REF_INTERVAL writes with the scheduler disarmed and the loop off, checked with the model of the ADDEND runs. ``ref_interval_write`` writes 1,000 to 1,250 ns at T(a) = 13,501.572 ns (ADDEND 2.6725 ns, SER_LATENCY 217, PPS_WIDTH 25), and the word of J must mark 13,750 ns in bin 6 and the word of J + 468 15,000 ns in bin 4. ``ref_interval_toggle`` makes 2,080 writes toggling between 1,000 and 2,000 ns, 1,600 and 3,125 ns, 2,500 and 1,000 ns and 1,000 and 1,250 ns at other addends and latencies, most of them timed so that an edge of the new interval falls in the words of J to J + 2, the time reaches a boundary of the new interval near J, or an edge of the old interval falls just before J. ``ref_interval_reset`` writes the values of the first resynchronization after reset before it starts, in three cases (J = R + 67, or R + 72 with an ADDEND write that restarts it), and checks that a CMD.STEP set up in R + 2 is refused. The time, the reference phase and every PPS bin of every cycle must follow the timing section's rules.
   * - ``top_random_cfg``, ``top_random_cfg_b``, ``top_midtrace``, ``top_hostbp_select``
     - Random selection, averaging, gauge, output mode and high-pass settings at every pulse boundary, configuration changes written mid-trace (including the period), and host backpressure with a selection, with every trace scoreboarded.
   * - ``top_counters``, ``top_irq``, ``servo_top_irq``, ``win_pending_irq``
     - Every counter against the model's count with traffic and injected errors, and every interrupt raised, masked, cleared and raised again with ``irq_o``: ``top_irq`` for 17 sources, ``servo_top_irq`` for the servo's nine (shaped, doubled, late and missing reference edges and a reference loss with relock) and ``win_pending_irq`` for WIN_OVERLAP.
   * - ``top_reset_select``, ``top_reset_early_access``
     - Reset in mid-traffic with a selection on and the partners reset too, and an APB access set up in the first cycle after reset.
   * - ``win_overlap``, ``win_pending``, ``nco_retune_off0``, ``nco_retune_off2``
     - A launch whose window would overlap the previous one, refused and counted, and an NCO increment change with the window at the smallest offsets, with the head bins flagged.
   * - ``win_pending_nco``
     - Windows of 32 bins that open 5,250 cycles after their launch with the time base 2 % fast, so every odd launch is refused while the window of the launch before it is pending, and a new NCO increment from launch 3 on. The model applies the refused launch's load ahead of the pending window, the window's own load at its c_0 (27 head bins unsettled) and the refused launch's load again after the window (27 last bins reached). Every trace and written record is compared with the model.
   * - ``nco_retune_off60``, ``nco_retune_off120``
     - An NCO increment change with the window starting part of the filter reach after the change (11 head bins unsettled) and past it (none), with the stored samples of every kept bin of the retuned pulse, and the records of every other pulse, checked against the model.
   * - ``carrier_shift``
     - Carrier phase shifts between pulses of a band-limited echo, with every bin past the echo onset turned by the shift to within the image bound of the sample path specification.
   * - ``full_scale_servo``, ``near_full_scale_servo``
     - Echoes above and just below converter full scale (with the trimmed samples saturated in the first), while the PPS servo loop runs and steps the time base, with the pulses before the first reference edge checked against the model.
   * - ``servo_dac_busy``
     - Software and loop DAC words behind a busy frame, at a 10 us interval with frames of 12,800 cycles: a software word during a frame is ignored, loop words wait and a newer one replaces a waiting one, a waiting word is dropped when the loop is turned off, and every frame matches the servo model.
   * - ``servo_count_zero``, ``servo_thresh_zero``
     - LOCK_COUNT and LOSS_COUNT at 0, which act as 1 (lock after one interval under the threshold, holdover after one missing interval), and LOCK_THRESH at 0, which never locks.
   * - ``servo_avg_zero``, ``servo_avg_max``
     - A reference loss with AVG_LOG2 at 0, where the held word is the last loop word, and at 15, where it stays within the averaging bound of the frequency correction word, then the relock.
   * - ``servo_accept_edges``
     - Edges with an error of exactly plus and minus ACCEPT_WIN, which are used with that PHASE_ERR, and one serializer bin beyond, which are outside. A 2 ns addend puts every timestamp on a whole bin.
   * - ``servo_edge_at_end``, ``servo_edge_before_end``
     - A timestamp that arrives in the cycle of an interval end, used as the second acquisition edge, and one that arrives a cycle earlier, which replaces the first edge.
   * - ``servo_held_step``, ``servo_whole_second``
     - The acquisition step held behind a software step of one second, and software steps of +1, -1 and +3 s while locked, with no lock loss, no phase error and every loop word as the model predicts.
   * - ``servo_windup``
     - A 15 ns reference phase jump at +2 ppm holds the DAC word at 0 for many intervals, then the loop relocks with an overshoot below the bound that the model predicts with conditional integration. The run also checks that the model's prediction without conditional integration exceeds that bound.
   * - ``servo_second_loss``
     - The reference returns for one edge and is lost again before the acquisition pair is complete: a second reference loss with REF_LOST and HOLDOVER, three missing intervals for each loss, and the relock.
   * - ``servo_loss_at_end``
     - While locked at +2 ppm, the edges of LOSS_COUNT - 1 intervals are dropped and the reference is moved so that the timestamp of the next edge arrives in the cycle of the interval end that completes the loss. The run checks that cycle against ``ref_phase_ns_i``. The loss and the return are decided together: missing, ref_loss, lock_lost and ref_return pulse in one cycle, HOLDOVER is set and REF_LOST never is, the averaged word is sent to the DAC in E + 5, the first timestamp of the next interval completes the acquisition pair, and the loop locks again. Every event, flag change, DAC frame and step is compared with the servo model.
   * - ``servo_cold_loss``, ``servo_first_loss``, ``servo_track_loss``
     - The reference lost in acquisition and in TRACK before lock: the loop switched on with no reference at all, the edges dropped after the first acquisition edge, and the edges dropped while tracking. Every interval that ends in ACQ_WAIT, ACQ_SECOND or TRACK without a used timestamp is missing, and at LOSS_COUNT of them REF_LOST and HOLDOVER are set and floor(avg / 2^16) is sent to the DAC, which in the first two runs is the word the loop started from. The reference then returns and the loop locks. Every event, flag change, DAC frame and step is compared with the servo model.
   * - ``servo_off_acquiring``
     - The loop switched off after the first acquisition edge and again in STEP while the frame of the frequency correction is on the pins: the flags stay clear, no further loop word is sent, the frame in flight is completed, and the next acquisition starts from that word and locks.
   * - ``servo_locked_range``
     - With ACCEPT_WIN at 40,000 ns, a reference jump of 35 us while locked gives an edge inside the window and out of range: PHASE_ERR reads 2^31 - 1, LOCKED falls, and the servo reacquires from ACQ_FIRST with a second step and locks again.
   * - ``loop_whole_step``, ``loop_write_rules``, ``loop_ref_loss_twice``
     - At the top level, with reference edges placed on the block's own interval boundaries: steps of +1 and -1 s while locked (LOCKED kept, PHASE_ERR 0, every DAC word unchanged, REF_TS seconds), a refused sub-second step, every timing rule of the register writes with the contents of WRITE_REFUSAL, and a second reference loss with CNT_REF_LOSS, IRQ REF_LOSS and the status flags. CNT_MISSING is read after lock and after the second loss, and must equal the count that the testbench derives from the rules for missing intervals, from the edges it placed and the interval ends of the block's time. That count includes the interval that ends in ACQ_WAIT before the first edge when the loop is switched on in the first half of an interval.
   * - ``win_overlap_step``
     - A forward step just after an ARM brings the new run's first launch, which has no spacing check, before the window of the previous run's last launch has opened. The capture refuses it with CNT_WIN_OVERLAP and IRQ WIN_OVERLAP and no trace, and the same ARM without the step is accepted.
   * - ``top_step_open_window``
     - Three runs armed back to back, each right after the last launch of the one before: the second 30 us ahead, which is accepted, and the third 30 us ahead followed by a forward step of 25 us, which brings its first launch while the second run's last window is still open. The reference model decides every refusal from the window timing and follows the refused launch as the sample path specification states (no window and no load at c_0, while its ring entry, its sequence number and its first NCO load are used as for any launch). Every trace, trailer, written record and stepped-run launch edge is compared with the model, the launch after the refused one has every bin streamer-invalidated and is not reinitialized, its tag lies one further from the last tag than across the plain ARM, and CNT_WIN_OVERLAP, IRQ WIN_OVERLAP, CNT_LAUNCHED and the late, skipped, stale and R error counts must equal the model's.
   * - ``top_step_open_window_nco``
     - The same with the second run at an NCO increment 2^31 from the others, so the increment loads of the ARM and of the refused launch decide how many head bins of the following pulses are unsettled. The refused launch's load comes in the first cycle after the second run's last window and reaches that window's last 27 bins, which the model mixes with the new increment.
   * - ``top_step_open_window_nco_phase``
     - The same with the second run's increment 2^24 above the others, so the cycle of each load also sets the NCO phase that every later pulse stores, and the record checks compare it with the model.
   * - ``top_step_open_window_arm_tag``
     - The same as ``top_step_open_window``, and the tag of the first pulse after an ARM must follow the last launch's by one, because the acquisition sequence number counts launches.
   * - ``top_step_after_reset``
     - STATUS read once after each of several resets, in each cycle from R to R + 7 and from R + 62 to R + 69, and a CMD.STEP set up in cycle R, R + 1, R + 2, R + 3, R + 4, R + 66 or R + 67 after a reset: STEP_BUSY as the timing specification gives it (1 in R to R + 2 and R + 4 to R + 66), each command refused with PSLVERR and WRITE_REFUSAL or taken, a taken step held until the resynchronization after reset ends and applied in its cycle J, and the TIME registers read every 20 cycles equal to the counting rule with the step and never decreasing.
   * - ``top_step_rollover``
     - Steps of nearly 10^9 ns forward and backward, with and without whole seconds and a fraction, whose cycle J - 1 lies just before a seconds boundary or just after one, and steps of plus and minus 10^9 ns, which are taken as zero. A step placed first sets the time exactly, and the TIME registers before, in and after cycle J must equal the counting rule computed in the testbench, with the nanoseconds below 10^9.
   * - ``top_rand_draws``
     - Draws of every constrained-random class, 50 of each pulse set and profile, with each APPLY check broken in turn, each checked against the rules by a function written apart from the constraints. Every legal and illegal pulse set is armed, and APPLY_STATUS must give exactly the reasons that the rules give. The run fails when a corner of interest was never drawn.
   * - ``top_random_geom``
     - Random period, window, selection and filter settings at every pulse boundary within the testbench's scene bounds, memory profiles inside the throughput target and host profiles drawn per pulse, one illegal set refused, with every trace scoreboarded.
   * - ``top_random_mem``
     - A memory profile drawn at every pulse boundary, with latency bursts beyond the specified latency and beyond the prefetch look-ahead and read and write error responses: every trace scoreboarded with each bin's streamer status taken from the written records, and CNT_RERR and CNT_BERR against the memory's error responses.
   * - ``top_random_pps``
     - A drawn list of reference faults (missing, doubled, glitched, early or late outside the window, loss and return) with random gaps while the servo is locked at 100 us, on the closed-loop timing plant of the lock runs. Every servo counter must rise by the count that the fault list gives, and the counters after each fault and every DAC frame must match the servo model. The testbench passes the plant's pulses through the glitch filter of the specification to feed the model, and fails on a pulse that starts in the front end's dead time, which it does not model.
   * - ``top_random_pps_s65``
     - ``top_random_pps`` on seed 65.
   * - ``cov_arm_selection``
     - An ARM of a set whose selection reaches past the window: refused with only the selection bit in the ARM reason, IRQ ARM_REFUSED set and the scheduler not armed. A good set is then armed and its pulses are checked against the model.
   * - ``cov_nco``
     - An NCO increment of 0x3010_0000 applied from pulse 2, whose phase steps through every entry of the sine table, with every trace, record and counter checked against the model.
   * - ``cov_modes_phase``, ``cov_modes_rate``, ``cov_modes_raw``
     - One output mode each, with a new set applied at every pulse boundary that steps through gauge lengths 1, 5, 100 and 256, every averaging length, high-pass settings and six selections (including one bin, a partial beat, a stride of 9 and a selection ending on the last bin), with every trace, record and counter checked against the model.

Chirp mode
----------

In chirp mode the reference model runs the sample path of release 1.0 over the whole capture window, that is W + C - 1 bins with the look-ahead, and passes both channels to the float64 compressor model (``jd_comp_model``). That model correlates block by block with the reference h_H that the loaded H stands for, exactly as the chirped launch and pulse compression section defines it, and divides by 2^COMP_SHIFT without rounding. The model then zeroes the output bins whose inputs include an unsettled bin, flags each output bin with the OR of the overrange flags of its C input bins and with a clamp, and hands the W compressed bins to the demodulator, gauge and packer models of gate mode. ``jd_env::model_launch`` runs one launch through these steps in either mode.

The compressor may differ from y(b)/2^S by 0.5625 LSB per part, and its own input differs from the float64 input by the rounding of the matched filter, so the compressed samples cannot be compared bit for bit. The comparison therefore differs from gate mode in these points:

* A stored sample may differ from the model by 0.5625 LSB plus six times the propagated input error, plus 0.1 % of the magnitude for the phase of the NCO table. The propagated error is the rounding ahead of the compressor, estimated at 0.35 LSB RMS per part, times the norm of h_H over 2^COMP_SHIFT. Gate mode allows 2 LSB plus 0.1 %. The same bound sets the step tolerance of each trace sample.
* The phase target is checked as in gate mode: 1 mrad RMS and 4 mrad peak against float64 on the same ADC samples, over the bins above the fading threshold, from the phases in the written records.
* Framing, every header field (including the launch mode, COMP_SET, CHIRP_BINS and COMP_BINS of header beat 2, which must be 0 in gate mode), the reinitialized and high-pass reset flags, the streamer-invalidated count and the launch edges are compared exactly. The faded, other invalid and overranged counts are exact except for bins whose fade or clamp decision lies within the error bound, which the model counts as slack. A bin more than 3 % below the fading threshold is taken as faded whatever its step, so a step near ±π on such a bin adds no slack in chirp mode.

The testbench loads the matched filter in chirp mode with an interpolating low-pass (a Kaiser-windowed sinc with its cutoff at 0.4375 of the bin rate and a DC gain of 0.25) in all 16 phases. H comes from the chirp's reference at the bin rate, h(j) = Σ_t coef(0, t)·c(16·(j + 16 - t)) for j < COMP_BINS, where c is the complex envelope of the transmitted chirp in serializer bins after its origin and coef(0, t) is phase 0 of the low-pass. h is therefore the echo of a point scatterer at a bin centre as the matched filter delivers it. It is scaled so that the largest part of H is 120,000, and COMP_SHIFT is chosen as log2 of the gain that the loaded H gives white input, rounded and kept within the range of the compressor's error bound (16 to 31), so that compressed backscatter keeps the level of its input. The 64-bin test chirp of the chirp-mode runs gives a gain of 99,284 and COMP_SHIFT 17. The synthesizer convolves its scatterers with the complex chirp (CHIRP_F0, CHIRP_RATE and CHIRP_BINS, origin at the launch edge at the pin) by overlap-save FFT, then heterodynes and quantizes as in gate mode.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Checks
   * - ``chirp_smoke``
     - Four pulses of 1,024 bins with a 64-bin chirp and a strain tone, from ADC samples to traces: every sample, header field, trailer count, written record and launch edge (with the gate high for 16·CHIRP_BINS bins) against the model.
   * - ``chirp_phase``
     - Phase steps against float64 on the same ADC samples, bins above the fading threshold, over five pulses of 4,096 bins, with ``check_phase.py`` on the exported stimulus. The script compresses with the h_H of the exported H on its own and checks the stored samples, the steps against the 1 mrad RMS and 4 mrad peak targets, and the testbench model.
   * - ``chirp_throughput``
     - Four full 131,072-bin pulses after the reinitialized first pulse, read latency uniform from 200 ns to 1.5 us, write channel stalled on 30 % of cycles, at a period of 493,744 ns, the shortest that the chirp window rule gives: zero streamer-invalidated bins in every trailer and zero streamer counters, and every trace against the model. The scheduler is disarmed after the fifth launch, so the drain cuts no pulse. ``+win_length`` and ``+comp_bins`` set a shorter window or another compression length when you narrow down a failure.
   * - ``chirp_points``
     - Point scatterers at bins 20, 140, 460, 511, 600 and 1,000, on both sides of the block boundary at 512 and in the range that a linearly reversed reference misplaces: the compressed peak of each point, in the written records of every pulse and in the model, on its own bin, and every trace against the model.
   * - ``chirp_midtrace``
     - The period shortened and lengthened, COMP_SHIFT raised by one (which does not reinitialize the pulse), and gauge and selection changed, each written in the middle of a trace, with every trace and record against the model.
   * - ``chirp_refused``
     - W = 2,048 and C = 65 at a 10 us period with the time base 1.6 % fast, so launches come 5,247.5 cycles apart against a window that counts as open for 5,248 cycles with its look-ahead and hop margin. Each refusal is decided by the window rule and by the model, a refused launch has no trace, the launch after it has every bin streamer-invalidated, CNT_WIN_OVERLAP equals the refusals, IRQ WIN_OVERLAP is set, and every trace is compared with the model.
   * - ``chirp_faded``
     - 400 bins of fiber without scatterers and without converter noise: the compressed bins whose inputs hold no echo are faded in every trace after the first, and CNT_FADE and IRQ FADE follow the model.
   * - ``chirp_ovr_span``
     - Single full-scale converter samples on input bins 100, 400, 402 and the look-ahead bin 1,030: each flags the C output bins whose inputs include it. Every trailer's overranged count must equal the count of the span rule computed apart from the model, and CNT_OVERRANGE and CNT_COMP_SAT the model's.
   * - ``chirp_reset_midblock``
     - A reset while pulse 2 is inside the compressor (output bin 300 leaving, input bin 1,964 filling a block) and its trace is on the stream, with the partners reset. An APB access set up in cycle R, then the block armed again on the H set and matched filter loaded before the reset, which a reset keeps: one frame cut, a trace for every later launch and none left over from the reset, and every trace and record against the model.
   * - ``chirp_mode_switch``
     - LAUNCH_MODE set to gate, chirp, gate and chirp again, each write made after a drain with ENABLE 0 and STATUS.IDLE 1, and a write of the other mode refused while enabled. Each mode runs three pulses from its own arming on the same scene, H set and matched-filter sets. Every trace and record is compared with the model, the first pulse after each change must be reinitialized and the others not, the chirp header fields must follow the mode, and every DAC sample must match the waveform of its mode.

The chirped launch, its DAC waveform, the drain and the compression sets are checked at the top level by the runs of ``tb_top`` below, the launch lead at the timing bench and the register rules at the control unit bench. The compressor and its FFT engines are checked on their own benches.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Checks
   * - ``top_dac_gate``
     - Gate mode: the DAC carrier on ``aom_dac_o`` while the gate is high at the pins, over five pulses whose last ones load a new NCO increment inside their own waveform, every DAC word against the model and 0 outside the pulses. A reset is then placed in the middle of a pulse, and the port must read 0 in reset and after it.
   * - ``top_dac_chirp_lat_d0_s0``, ``top_dac_chirp_lat_d0_s255``, ``top_dac_chirp_lat_d63_s0``, ``top_dac_chirp_lat_d63_s255``
     - Chirp mode at DAC_LATENCY 0 and 63 against serializer latencies 0 and 255, with the launch edge moved by about 1.25 bins from one launch to the next: every DAC sample against the model, the waveform's origin fitted to the samples and taken to the DAC pin, and the gate edge at the serializer pin, each within one bin before its grid time, and the gate width of 16·CHIRP_BINS bins.
   * - ``top_dac_chirp_amp_d63_s0``, ``top_dac_chirp_amp_d0_s255``, ``top_dac_gate_amp_d63_s0``, ``top_dac_gate_amp_d0_s255``
     - Two launches at the shortest period that APPLY allows in the mode (11,877 ns in chirp mode with W = 2,560 and C = 64, set by the window check, and 10,000 ns in gate mode, set by the period check), a CHIRP_BINS of 512 or a GATE_BINS of 854, and DAC_AMP 8,191. DAC_AMP 1,000 and another CHIRP_F0 are applied at launch 0 for pulse 1. At DAC_LATENCY 63 with serializer latency 0 the capture at launch 0 falls inside pulse 0's samples, and at DAC_LATENCY 0 with serializer latency 255 before them. Every DAC sample of both pulses must be within 2 LSB of the float64 waveform, with 0 outside them, both edges on the grid, and an ARM with a period 1 ns shorter refused for the check that binds.
   * - ``top_chirp_drain``
     - ENABLE cleared right after a chirp-mode launch. LAUNCH_MODE and H set writes are tried through the drain with STATUS read after each pair. A write is refused while a later STATUS read still shows IDLE 0 and taken once an earlier read shows 1, the last pulse's trace is whole and ends before IDLE rises, IDLE rises no earlier than 512 cycles after that pulse's last compressed bin, IRQ IDLE is set, no launch is left, and the next run in gate mode has the gate-mode width.
   * - ``top_chirp_set_switch``
     - An APPLY captured at launch n moves COMP_SET from A to B, with STATUS.ACTIVE_COMP_SET and COMP_BUSY checked before and after. H_DATA_Q of set A is written back to back until one write is taken: it must come after launch n + 1 and after pulse n's last input bin, and no later than 8 cycles after its last output bin. Every bin of the pulses on each set is compared with the impulse reference of its own set, and the two sets' models must differ.
   * - ``top_chirp_apply_reject``
     - Each chirp-mode APPLY rejection (CHIRP_BINS and COMP_BINS 15 and 513, COMP_SHIFT 15, the sweep start and end one step past plus and minus 0x1800_0000, the largest rate, and the window one sample or one look-ahead bin too long) with its reason bits and IRQ REJECTED, each boundary that passes beside it, an ARM refused for two checks at once, and the gate width and trace header of every launch against the set in force.
   * - ``top_chirp_comp_shift``
     - An APPLY in chirp mode with COMP_SHIFT 15, one below the range of the compressor's error bound, must be refused with the field range reason, IRQ REJECTED and no PSLVERR, and the set in force (COMP_SHIFT 17) must stay. An APPLY with COMP_SHIFT 16 is then taken. Every trace and record of the six pulses is compared with the model of the set in force. Known issue: APPLY still takes COMP_SHIFT 10 to 15 in chirp mode, so the run fails at 15.
   * - ``top_chirp_regs``
     - VERSION and the reset values of the new registers, the field widths, H_DATA_I staged and H_DATA_Q read as 0, H_ADDR counting to the end of each set and wrapping, LAUNCH_MODE refused with ENABLE set and while STATUS.IDLE is 0, DAC_LATENCY refused while armed and right behind an ARM and taken once disarmed, H_DATA_Q refused on the next pulse's set and while APPLY is pending and taken on the free set, and a gate-mode ARM with the chirp fields out of range accepted.
   * - ``top_chirp_regs_idle_edge``
     - The ``top_chirp_regs`` run with the cycle at which a drain of idle units ends. With ENABLE cleared in access cycle A, STATUS.IDLE must read 0 in A + 513 and 1 in A + 514, and a LAUNCH_MODE write set up in A + 512 is refused while one set up in A + 514 is taken.
   * - ``top_chirp_disarm_cancel``
     - DISARM or ENABLE cleared around a decided chirp-mode launch, with DAC_LATENCY 63 so that the DAC runs ahead of the gate and a cancelled launch has already sent samples. Each case checks the launches and gate edges at the pins, PULSE_INDEX_LO, the gate width of a launch that leaves, and every DAC word against the model, in which a cancelled launch's waveform falls silent.
   * - ``top_chirp_disarm_cancel_edge``
     - The same at the cycles that the specification states. A command written in access cycle a reaches the scheduler in a + 1, so a launch due by a + 2 still leaves, a later one is cancelled, and a cancelled launch's DAC samples stop from a + 4.
   * - ``launch_lead``
     - At the timing bench, every ``gen_launch_o`` 48 cycles ahead of its ``launch_o`` with the same bin and ring entry, across steps, and every ``step_notice_o`` the same lead ahead of its ``step_o`` with the same value. A disarm just after ``gen_launch_o`` cancels that launch and raises ``gen_cancel_o``.
   * - ``launch_cancel_edge``
     - A disarm that reaches the scheduler one or two cycles before ``launch_o``: the launch leaves or is cancelled as the launch lead rule gives, with the delay from the register write to the scheduler measured first.
   * - ``chirp_gate``
     - Chirp mode at CHIRP_BINS 16 and 40: consecutive launches on the grid with a gate of 16·CHIRP_BINS bins, and every capture window as long as the window with its look-ahead. Back in gate mode the window has no look-ahead.
   * - ``arm_held_step``
     - A step whose notice comes before an ARM and whose ``step_o`` finds the scheduler armed, taken and refused. The launches move as for any step taken while armed, and a step that leaves the next grid point more than 2^30 ns away disarms at J - 4.
   * - ``chirp_guard``
     - The chirp-mode window rule at its limit, with W = 1,024 and C = 16, so a window counts as open for 2·(W + C - 1 + 512) = 3,102 cycles. Each case runs two launches, disarms after the second and arms again with T0 placed so that the new run's first window starts 3,100 or 3,102 cycles after the last window. This spacing needs no step or fast addend, because an ARM takes a T0 from 4,096 ns ahead. At 3,100 cycles, the last slot of the hop, the launch is refused: exactly one ``win_overlap`` event at its c_0 + 4, CNT_WIN_OVERLAP 1, IRQ WIN_OVERLAP set, no window and no trace, while its gate leaves on the grid and CNT_LAUNCHED counts it. At 3,102 cycles, and in gate mode at 3,100 cycles, the launch is accepted with no event, CNT_WIN_OVERLAP 0, IRQ WIN_OVERLAP clear, its own window and its trace. In every case the testbench decides the outcome from the window rule on the observed launch edges, checks every launch on its grid and every window start against the slot of its launch edge and every window's length, and requires the launch after the new run's first to open its window and to be traced.
   * - ``regs_unit_chirp_regs``
     - At the control unit bench, the reset values and static outputs of the chirp and compression registers, every shadow field captured by ARM and APPLY and refused while APPLY is pending, LAUNCH_MODE taken only with ENABLE clear and the drain over (refused in a drain up to the cycle before IDLE rises), DAC_LATENCY frozen from ARM until disarmed with the ARMED refusal bit, and the H coefficient port with its strobes, address stepping, wrap and APPLY refusal, with every beat checked at the compressor port.
   * - ``regs_unit_chirp_checks``
     - The ARM decision keeping its cycle in chirp mode, every chirp-mode APPLY and ARM check at and one step around its limit (lengths, output shift, start offset, sweep end, window with look-ahead and hop), the reasons together, gate mode ignoring the chirp fields, the reinitialization on a change of the fields that shape the chirp and its reference, and random fields drawn near every limit against an outcome written from the specification.
   * - ``regs_unit_comp_sets``
     - The H set rule across COMP_SET changes with pulses in flight, in gate and chirp mode: which set is busy after ARM, during a pending APPLY, at the switch, while the last pulse on a set leaves the compressor, through a drain and after a new ARM, with the setup cycles on both sides of each change. STATUS.IDLE waits for the compressor through the whole hold, and a compressor busy in its last cycle restarts it.
   * - ``regs_unit_comp_counters``
     - The overrange source of each mode (the capture in gate mode, the compressor in chirp mode) in CNT_OVERRANGE, CNT_COMP_SAT and IRQ COMP_SAT with ``irq_o``, a W1C and a counter clear in the cycle of a new clamp, and the counter saturating from a preset count.
   * - ``compress_impulse``
     - At the compressor bench, 32 pulses of 2,048 bins with a 16-bin chirp reference and point scatterers in X, each the reference's echo, at every input position of a block. The check script also requires every scatterer's compressed peak on its own bin.
   * - ``compress_tones``
     - Tones in one to three bins over eight pulses, alternating a 64-bin random reference on set 0 and a 512-bin chirp on set 1, with clamped parts and ``sat_bin`` events required.
   * - ``compress_fullscale``
     - H at the full range of its parts on set 0 and a 512-bin random reference on set 1, with inputs at the output limit and random gaps between pulses, so that parts are clamped and ``sat_bin`` is raised.
   * - ``compress_sizes``
     - Window widths of 32, 544, 1,600 and 1,025 bins at 16 and 512 reference bins with random overrange flags and gaps, and COMP_SHIFT at both ends of the range of the error bound (31 and 16).
   * - ``compress_flags``
     - A single overranged input at the first and last bins, at the block edges at 512 and 1,024 and at the ends of the look-ahead, and 1, 2, 16 or 27 unsettled head bins, on both sets: each output bin's overrange flag is the OR over its input span, and every bin whose span holds an unsettled input is zero.
   * - ``compress_unsettled_any``
     - Unsettled bins inside the window and in the last look-ahead bin, which the sample path never makes but the timing and flags rule of the compressor covers, with the same zeroing.
   * - ``compress_set_switch``
     - Pulses alternating between the sets, with the set of the pulse two back rewritten as soon as it is free and COMP_BINS changed. At least one write must land in a set whose last pulse is still leaving, and every pulse must use the H that it captured.
   * - ``compress_bypass``
     - Gate mode, then chirp mode, then gate mode again: in gate mode every output equals the input, and the chirp-mode pulses in between are compressed.
   * - ``compress_reset``
     - A reset in the middle of the second pulse, a pulse starting and an H write in the first cycle after reset, and a reset of the empty unit, after which both sets still hold their H.
   * - ``compress_random``, ``compress_random_seed2``
     - 24 pulses each with random widths from 1 bin up (including 511, 512, 513 and 1,024), reference lengths, sets, shifts, gaps, overrange flags and unsettled heads, and sets rewritten between pulses.
   * - ``compress_longest``
     - The longest window with 512 reference bins, whose look-ahead bins carry bin numbers past the 17-bit field, followed by a 32-bin pulse on the other set.
   * - ``compress_shift16``, ``compress_shift31``
     - COMP_SHIFT at each end of the range of the error bound, 16 and 31, with H over the whole range of its parts: set 0 random within ±131,071 with 3 % of the parts at the limits, set 1 with every part at ±131,071, and for the seventh pulse set 0 rewritten with a 512-bin chirp reference whose largest part is 128,178 after scaling. Eight pulses of 1,600 bins take full-scale input, random within ±16,383 or with every part at ±16,383. At COMP_SHIFT 16 four of the pulses are scaled down until their RMS output part is 6,000 LSB, so that most parts stay unclamped, and at 31 every pulse stays at full scale. Every part that is not clamped must be within 0.5625 LSB of the float64 result, in the testbench and in ``check_compress.py``, and both require more than half of the parts to be unclamped with an exact value that cannot round to 0.
   * - ``pc_fft_impulse``
     - At the FFT engine bench, on the forward and inverse engines at 1,024 and at 64 points: impulses at every position of the input stream, mostly back to back, at the full-scale corners with the most negative code included.
   * - ``pc_fft_tone``
     - Full-amplitude tones on whole and fractional bins (0, 1, 2, a quarter, half and the last bin, 0.5, 3.25 and random ones).
   * - ``pc_fft_random``
     - 24 blocks of random full-range input per engine with drawn gaps.
   * - ``pc_fft_gaps``
     - Listed gaps between blocks (none, one, a block length and the latency, each with its neighbours), inputs that drive the words to their largest values, constant blocks, and a reset with blocks in flight.

Constrained-random classes
--------------------------

The random runs draw their stimulus from classes with ``rand`` fields and constraints, once per pulse or per scenario, seeded from the run's ``+seed``. Per-sample noise still comes from the environment's own xorshift generator. Verilator solves the constraints through the Z3 solver, which must be on the PATH. After every draw an independent function checks the result against the rules, and a failed ``randomize()`` or a broken rule fails the test. Each run prints how many objects of each class it drew and how often each corner came up.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Class
     - Fields and rules
   * - ``jd_rand_pulse_cfg``
     - Period, round trip, window offset and length, gauge, high-pass k, output mode, averaging, output shift, trace start, count and stride, gate width. The constraints state the APPLY checks of the register map. With ``set_illegal`` it breaks exactly one chosen check for rejection tests, and ``jd_apply_rules`` gives the reason bits that the block must report.
   * - ``jd_rand_mem_profile``
     - Read latency range up to 1.5 us, write-response latency, write-stall share up to 30 %, latency bursts beyond the specified latency and beyond the prefetch look-ahead, read and write error responses.
   * - ``jd_rand_host_profile``
     - TREADY duty from 30 %, stall runs inside a trace and stalls across one or two traces.
   * - ``jd_rand_pps_scenario``, ``jd_rand_pps_fault``
     - Three or four reference faults with their gaps in intervals: missing edges, at most one loss of LOSS_COUNT to LOSS_COUNT + 2 edges and the return, a doubled edge inside the acceptance window, a glitch shorter than GLITCH_MIN, an edge early or late outside the window.
   * - ``jd_rand_scene``, ``jd_rand_tone``
     - One to four strain tones with bin, amplitude, frequency and phase, the share of a common polarized scatterer with its angle and phase, and the scatterer density.

Coverage
--------

``make test`` builds every bench with ``--coverage-line --coverage-user``, and each run writes its own data file next to its log (``build/runs/NAME.cov.dat``). ``make coverage`` then merges the files of every run listed by the ``dv/mk`` fragments with ``verilator_coverage``, writes the merged data, an lcov file and annotated sources under ``build/coverage``, and prints the report (also kept as ``build/coverage/report.txt``). It fails when the data of a run is missing (a run marked as a known issue that failed is named and left out), when a line of the data cannot be parsed, when the design is below 90 % of lines or of branches, when an exclusion matches nothing, or when a cover point bin has no hits and is not listed as a known zero. Run ``make test coverage``. Any other goal, including the mutant builds, builds the benches without coverage unless you give ``COVERAGE=1``, and ``make run-NAME`` builds with coverage so that a single run refreshes its own data. You can name several runs in one command (``make -j3 run-top_e2e run-top_phase run-top_smoke``), and each bench that they use is built once before its runs start.

Only the RTL counts. ``dv/coverage/coverage.vlt`` turns line coverage off in the testbenches and in ``rtl/sim`` (covergroups there still count), and the report leaves out any other point outside ``rtl``. The coverage build also splits generated functions at 500 statements, because the function that registers the design's coverage points is otherwise too large for gcc to compile in reasonable time. The benches are compiled at -O1, except that ``tb_top`` compiles the code that runs every cycle at -O2 and ``tb_servo`` compiles all of its code at -O2. For ``tb_top`` this gave the same log and the same coverage data as -O1, bit for bit, and took ``top_servo_lock_max`` from 1,280 s to 1,046 s, with both binaries run side by side on a loaded 8-core machine (``make run-top_servo_lock_max``). The build took as long as at -O1 (183 s against 189 s from an empty compiler cache with ``BUILD_JOBS=2``), while -O2 for all of the bench's code took 298 s and gave slower runs than -O2 for the per-cycle code alone. The counting is as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Measure
     - Counted from the merged data
   * - Line
     - A source line of the RTL that lies in the statement range of at least one line or branch point. It is hit when any of those points has a count above zero in any run and any bench.
   * - Branch
     - Every if arm and else arm (points of type branch), every case item and every arm of an else-if chain (line points marked case or elsif). It is hit when its count is above zero.
   * - Unit
     - The files of a top-level unit and its sub-modules, mapped in ``dv/coverage/units.txt``. The time base's counter modules, which the scheduler and the servo also use, count once under the time base, and the reset synchronizer, the RAM wrapper and the shared package count under ``jd_top``. A design file that no line maps fails the report.

Points are merged by file, line and column across the benches, so a module that appears in several benches or instances counts once.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds every exclusion with its reason. An exclusion names a file pattern and a regular expression on the source text (one line, or a region from a begin pattern to an end pattern), never a line number, so it follows the code through edits. The report lists the points that each exclusion removed. A line that a test could reach gets a test, not an exclusion.

Cover points
~~~~~~~~~~~~

The cover points are covergroups. Because ``get_coverage()`` returns 0 under Verilator, the report reads their bins from the data files. Covergroups in ``dv/env/jd_coverage.svh`` sample the received traces in the scoreboard and the servo model's state in ``tb_servo``. Monitors in ``dv/coverage/jd_cov_monitors.sv`` are bound to the ports of the control unit, the phase demodulator, the state streamer, the pulse compressor and the top level, and to the map lookup of the streamer's read side, in every bench that contains them. ``jd_cov_comp_mon`` is bound to ``jd_pulse_compress`` and ``jd_cov_hwrite_mon`` to ``jd_control``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Covergroup
     - Bins
   * - ``cg_output_mode``
     - Output mode (phase, strain rate, raw) by gauge length class (1, 2 to 15, 16 to 255, 256) by averaging (1 to 16 bins), from the trace headers.
   * - ``cg_selection``
     - Selection start (bin 0 or later), count (1, 2 to 7, whole beats, longer), stride (1, 2 to 7, 8 or more), and a selection that ends on the last bin of the window.
   * - ``cg_trailer``
     - Streamer-invalidated (late) bins per trace (none, 1 to 31, 32 or more), faded bins and samples lost to the host.
   * - ``cg_read_latency``, ``cg_stream_event``
     - Read latency from AR to the first R beat below 200 ns, in the lower and upper half of 200 ns to 1.5 us, and beyond, and late, skipped, stale and dropped events.
   * - ``cg_map_deadline``
     - A failed-write map answer that arrives in the cycle in which the first hit in its prefetch slot is classified, the latest that the read side can produce. The read-out takes the bit two stages later, which is the margin of one cycle that the state streamer design states.
   * - ``cg_apply_reject``
     - Every APPLY rejection reason and every ARM refusal reason, as software reads them in APPLY_STATUS, and an ARM refused with reason 0.
   * - ``cg_servo_state``
     - Every servo state and every transition of the servo model that the PPS servo section allows.
   * - ``cg_irq_source``
     - Every interrupt source, as software reads it set in IRQ_STATUS.
   * - ``cg_phase_step``
     - Phase steps within 256 LSB of plus and minus pi, exactly minus pi, small steps, and faded bins, at the demodulator's output.
   * - ``cg_host_stall``, ``cg_trace_skipped``
     - Host backpressure inside a trace, across the end of one trace and the start of the next, short and long stalls, and a trace skipped because the host held the stream.
   * - ``cg_reset_trace``, ``cg_stream_reset``
     - Reset between traces and in mid-trace, and with reads or writes outstanding on the AXI port.
   * - ``cg_period_change``
     - A period register written between traces and in mid-trace, and an APPLY of a new period in mid-trace.
   * - ``cg_comp_block``
     - The position within its 512-bin hop of every compressed output bin and of each pulse's last bin (first, middle, last of the hop), and the number of hops in a pulse (one, two, several), in chirp mode.
   * - ``cg_comp_set``
     - COMP_SET of each chirp-mode pulse after the first at the compressor input (set 0, set 1), kept or switched from the pulse before, and a switch while the other set is still busy.
   * - ``cg_comp_flags``
     - A clamped output bin, an overranged output bin and an unsettled input bin in chirp mode.
   * - ``cg_comp_mode``
     - Gate and chirp launch mode, at the first input bin of each pulse.
   * - ``cg_h_write``
     - An H_DATA_Q write taken and one refused with PSLVERR, at the register port.

A bin at zero fails ``make coverage`` unless ``dv/coverage/known_zero.txt`` lists it with its reason.

Of the streamer runs, only ``streamer_map_deadline`` hits ``cg_map_deadline``. It holds each B response until close to the next pulse's request for the first bin of its burst, with the release swept over 32 cycles, answers each read one cycle after its AR with every beat in the cycle of its bin's request, and fails every write of the odd pulses, so that a burst's failed-write bit changes from pulse to pulse. It requires at least one HIT and one STALE first record whose AR was raised in the cycle before the request. In a copy of the RTL whose map answers two cycles late (a planted fault in that copy only), the run stops on ``a_map_in_time``, while ``streamer_edge_ar``, ``streamer_edge_rbeat``, ``streamer_order`` and ``streamer_stress`` pass.

Protocol models and formal
--------------------------

``make model`` runs the two Murphi models of the streamer protocol (it needs the Debian package rumur and is not part of continuous integration). ``make formal`` runs the SymbiYosys proofs of the state streamer, its failed-write map, the time base and the pulse compressor, at small sizes set by parameters of the same RTL. The streamer's order, outstanding bounds and counted misses, and the failed-write map's queue bound and its answers, are proved without a depth bound by k-induction. So are exactly-once service for the two pulses of its harness and, under one assumption that the design document states (four values of the addend's fraction), the time base's properties. The time base with every fraction and the compressor's output buffer, latency and event queue are bounded, each at a stated depth. A task that fails, stays undecided, times out or leaves no result fails the target. The script can list a task as a known issue, whose counterexample is then reported as XFAIL, and no task is listed. Every proved property except the deadlines of the exactly-once witness, which belong to the small configuration, also runs in simulation as a concurrent assertion, in the streamer's and the map's RTL and, for the time base, in ``dv/sva/jd_time_base_sva.sv``, which the servo, timing and top-level benches bind to ``jd_time_base``, and for the compressor in its RTL and in ``dv/sva/jd_pc_sva.sv``, which the compressor and top-level benches bind to ``jd_pulse_compress``. The streamer model section of the design document gives the sizes, properties, engines, depths, results and times.

The streamer is proved to read and write every record exactly once under the bounds for exactly-once service in the state streamer section of the interface specification, at its small configuration, for a reinitialized pulse and the pulse after it, each of two bursts, and the read-ahead into a third. ``make formal`` proves it twice. ``once`` is bounded at depth 312 and has a limit of 2,400 s, and it comes with a check that its depth reaches every response and write and a check that its properties fail below the period bound. ``once_induct`` proves the same properties and the RTL's own assertions at every depth by k-induction. It asserts invariants that tie every write's and read's progress to the time since reset, and it counts the reads and writes of one burst that the solver chooses, which is read and written at most once and, where its pulse calls for it, by a deadline. Its assumptions are those of ``once``. Its harness stops after two pulses, so it does not cover a longer run of pulses. That no record is read or written twice, that reads and writes keep their order, and that every record not read or not written is counted, are proved at every depth on a free memory side. In simulation the same property is checked by ``dv/sva/jd_stream_once_sva.sv``, which the streamer testbench binds to ``jd_state_streamer`` with the product bounds. It watches the memory side and checks only while every bound has held since reset and ENABLE has stayed high, so at the end of each run it prints whether the bounds were kept and how many responses it checked. A run that breaks a bound on purpose is checked only up to that point.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Runs
     - Bounds
     - Responses checked
   * - ``streamer_order``
     - kept
     - 527,808
   * - ``streamer_order_seed2``
     - kept
     - 804,288
   * - ``streamer_throughput``
     - kept
     - 655,360
   * - ``streamer_dr3_slverr``, ``streamer_rerr``, ``streamer_reinit``, ``streamer_drain``, ``streamer_reset_mid``
     - kept
     - 23,552 to 32,768 each
   * - ``streamer_drain_sweep``
     - kept
     - 2,301
   * - ``streamer_reset_noreinit``
     - kept
     - 0, because no reinitialized pulse follows its reset
   * - Every other streamer run
     - broken by the run's memory settings (latency bursts, long write or AW stalls, late B responses, beats held to the last cycle)
     - up to the break

With a deliberate fault in a copy of the RTL outside the repository, the module fails ``streamer_order``: ``a_once_no_drop`` when the write buffer takes a burst only while it is empty, and ``a_once_no_late`` when the read side frees a prefetch slot one request early.

The pulse compressor is proved at a transform of 16 or 64 points, which ``JD_COMP_LENGTH`` selects in the same RTL, with the capture's window rule and the register ranges as the constraints on its input. The Formal proofs section of the pulse compressor design gives the harness, the assumptions and the constants at each length. All three proofs are bounded, because abc bmc3 slows to tens of seconds per step from the first output read on, and the k-induction attempt with invariants (``pc_latency_prove``, run only by name) gave no answer. The same properties run in simulation in the unit's own assertions (``pair_age_a``, ``latency_exact_a``, ``no_overflow_a``, ``no_underflow_a``, ``start_never_missed_a``) and in ``dv/sva/jd_pc_sva.sv``, which ``tb_compress`` and ``tb_top`` bind to ``jd_pulse_compress``. With a deliberate fault in a copy of the RTL outside the repository, in which the sequencer ends every pulse one bin early, ``compress_impulse`` stops on ``a_pc_bin_leaves``.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 34 20

   * - Task
     - Points
     - Depth
     - Result
     - Time
   * - ``pc_latency``
     - 16
     - 108
     - pass
     - 83 to 90 s (273 to 617 s with bmc3 alone)
   * - ``pc_queue``
     - 64
     - 260
     - pass
     - 207 to 281 s
   * - ``pc_buffer``
     - 16
     - 130
     - pass. With bmc3 alone, beside a layout, a synthesis and three other proofs, it reached step 123 when an old limit of 900 s stopped it
     - 199 to 258 s (393 to 1,491 s with bmc3 alone)
   * - ``reach_pc_output``
     - 16
     - 200
     - fails at step 97 as intended
     - 20 s
   * - ``reach_pc_queue``
     - 64
     - 250
     - fails at step 196 as intended
     - 66 s
   * - ``reach_pc_pair``
     - 16
     - 140
     - fails at step 93 as intended
     - 18 s
   * - ``pc_latency_prove`` (by name)
     - 64
     - unbounded
     - undecided, base case passed, induction step stopped by the 480 s limit (abc pdr on the same harness reached frame 21 in about a minute without closing and was stopped by hand)
     - 480 s

The ``reach`` tasks hold a deliberately false assertion each, which shows that the depth of its proof reaches the case: the last bin of a pulse leaving (step 97, within the 108 steps of ``pc_latency``), three pulses in the event queue (step 196, within the 260 steps of ``pc_queue``) and a read of the watched pair after its write (step 93, within the 130 steps of ``pc_buffer``). The shorter times were taken with one other proof or one simulation beside it, and the longest within continuous-integration runs, where every core is busy. ``pc_latency`` and ``pc_buffer`` merge sequentially equivalent registers (ABC's ``scorr``) and rewrite the logic (``dc2``) before ``bmc3``, which reach the same depths. Run one after the other on the same loaded machine, ``pc_buffer`` took 199 s that way and 1,155 s with bmc3 alone, and ``pc_latency`` 83 s and 459 s. With the same two steps, ``reach_pc_output`` and ``reach_pc_pair`` still failed at steps 97 and 93, and the trace of ``reach_pc_pair`` replayed on the unreduced model. The other tasks keep bmc3 alone. ``pc_latency`` has a limit of 1,800 s and ``pc_buffer`` one of 3,600 s, at least twice the longest time seen, and at depth 112 ``pc_latency`` had not finished when a limit of 480 s stopped it.

Mutants
-------

``make mutants`` applies the rows of ``dv/mutants.tsv``, deliberate one-line test bugs, to copies of the tree and runs the test named in each row. ``dv/mutants.rst`` describes the table and its rules.

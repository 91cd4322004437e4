Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and the plan. Each finding below came with a failing case, and the architecture carries each fix. A second reading of the plan added the cases R2-1 to R2-5. The cases R3-1 to R3-7 are faults that were found in the design and its tests once the units ran together, and each was fixed at its cause. The cases R4-1 to R4-13 came from the servo, sample-path, formal and coverage work that followed, and R4-5 replaces the rule of R3-2. The chirped launch and pulse compression of release 1.1 was reviewed in the same way before its design work, which gave DR-15 to DR-19, and the cases R5-1 to R5-9 were found in its design and tests.

The Covered by column names the tests and runs that cover each case. A run named there is a ``make test`` run unless another target is given, and a task in parentheses after ``make formal`` is one of its proof tasks. The last column gives their result on the RTL of this release. Passed means that the run was seen to pass on this release, in ``make test`` or by ``make run-NAME``, and that the proof task passed in ``make formal``. A reach or sanity task passes when it fails as it must. The long runs that are started by name, outside ``make test``, give their result where they were run on this release. The synthesis and layout rows were not run again for this table, and their figures are in the Results of release 1.0 section of the README, each with the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 5 27 7 25 20 16

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Result on this release
   * - DR-1
     - At a 10 us period, which is not a multiple of the 3.75 ns bin, a window snapped to a fixed slot placed bin b 0, 1.33 or 2.67 ADC samples after its launch in a three-pulse cycle, so the conjugate product compared different speckle.
     - high
     - The window start's position within its slot (alignment phase, 0 to 15 serializer bins) selects one of 16 matched-filter phases, so bin b is centred offset + 4b ADC samples after its own launch edge.
     - ``top_dr1`` (recovered tone and bin-0 delay per trace)
     - Passed, recovered tone within 3.907 mrad of the injected one over 94 bins (limit 100 mrad), three alignment phases seen
   * - DR-2
     - A late, stale or faded partner bin b-L gave Δ = δ(b) - 0, which entered bin b's high-pass state and was output unflagged for about 2^k pulses.
     - high
     - The delay line carries valid and faded bits. When b or b-L is bad, b outputs the invalid code and y is written back unchanged.
     - ``top_dr2_l8``, ``top_dr2_l64`` and ``gauge_dr2`` (latency bursts with L = 8 and 64, fades), ``gauge_dr2_hp`` (the same bursts and fades with the high-pass on at k = 4)
     - All four passed. The first three show no unflagged output differing from the run without the bursts. In ``gauge_dr2_hp`` every one of the 72 good bins with a late partner and 1,105 with a faded partner gave the invalid code and kept y0, and all 26 pulses matched the model with y carried by the model, including 1,152 unflagged outputs in the 16 pulses after a late partner
   * - DR-3
     - A persistent write error or a write stall longer than the buffer let the 4-bit tag alias after 16 failed writes, so a 17-pulse-old record was accepted.
     - high
     - A 4,096-bit failed-write map, set on drop or B error and cleared on OKAY. A read of a marked burst is stale whatever its tag. The map is one RAM macro behind a read-modify-write queue.
     - ``streamer_dr3_slverr``, ``streamer_dr3_awready``
     - Both passed
   * - DR-4
     - A forward step of 0.6 P shortened a launch interval below the round trip, and a step of 2.5 P left the countdown negative and launched on consecutive cycles.
     - high
     - Grid points too close to the previous launch are skipped and counted. A negative remainder adds P once per cycle with launches suppressed. A step beyond range disarms with an interrupt.
     - ``launch_steps``, ``launch_subbin_step``
     - Both passed
   * - DR-5
     - After disable, new set, enable and arm, the first pulse ran on an unchecked ring entry at the old state base and the old period.
     - high
     - Arming checks the shadow set and captures it as the first pulse's configuration, or is refused.
     - ``arm_newset``
     - Passed
   * - DR-6
     - Reset after beat 6 of a 16-beat write burst made the memory attribute the next burst's beats to the old one, so later records landed 20 bins off with a valid tag.
     - high
     - The AXI partners are reset with the block. A reset of the block alone follows a drain to IDLE. A reset mid-trace ends the frame without TLAST.
     - ``top_dr6``, ``streamer_drain``, ``streamer_reset_mid``
     - All three passed
   * - DR-7
     - The countdown and the time base needed a 51 to 62-bit compare and add in a one-cycle recurrence, and a step chained four carry chains.
     - medium
     - Fraction and integer parts held apart with a registered carry, decisions one cycle ahead, steps precomputed and loaded at a known cycle.
     - ``make synth`` of ``jd_time_base`` and ``jd_pulse_scheduler`` (slow-corner setup slack after synthesis and after layout, in the Synthesis and layout section)
     - Not run for this table. The Synthesis and layout section gives the WC setup slack of the whole design after ``make synth`` and of each unit after ``make pnr``.
   * - DR-8
     - A 24-bit high-pass state at k = 10 stuck at 511 LSB when the fiber went quiet.
     - medium
     - Stored samples reduced to 15 bits, state widened to 30 bits with 8 fraction bits, leak rounded to nearest, y saturated, k from 4 to 16.
     - ``dr8_k10`` and ``dr8_k16`` (impulse and 2,000 quiet pulses, SciPy lfilter cross-check). The full 10^4 pulses run by name as ``make run-dr8_k10_long`` and ``make run-dr8_k16_long``, outside ``make test``.
     - ``dr8_k10`` and ``dr8_k16`` passed, 0 values outside the dead band. The runs of 10^4 pulses, by name, passed with 0 values outside (largest distance 511.97 of 512 LSB at k = 10 and 4,637 of 32,768 at k = 16).
   * - DR-9
     - The formal property "written exactly once" failed within a few bursts because full buffers drop write bursts.
     - medium
     - Two property sets: one with no memory assumption (order, no duplicate, every missing record in a counted burst), and exactly-once under stated latency and stall bounds with the depth stated.
     - Streamer assertions in every streamer run, and ``make formal``: ``order`` proves the first set at every depth by k-induction with a free memory side, and ``once`` proves exactly-once under the bounds to depth 312 (the unbounded proof of exactly-once is a listed miss).
     - All 24 streamer runs passed. ``order`` and ``once`` passed, and ``reach_once`` and ``once_tight`` failed as they must.
   * - DR-10
     - A trace selection reaching past the window left samples due at the end of the pulse, so the packer misframed or hung.
     - medium
     - APPLY rejects count 0, stride 0 and start + (count - 1)·stride ≥ length. The packer closes every started trace before the next header, with an assertion.
     - ``apply_checks``, and the selections of ``top_random_cfg``, ``top_random_cfg_b`` and ``top_midtrace`` with every trace framed and scoreboarded
     - All four passed
   * - DR-11
     - The lock and time-error target needs 230 intervals, which at 1 s is 1.2·10^11 cycles, and below 1 ms the offset drifts less than one bin per interval.
     - medium
     - The target is measured in the servo testbench at a 1 ms interval, lock within 30 intervals is checked at the top level at 1 ms, and the 1 s interval is not simulated.
     - ``make run-servo_lock_max``, ``run-servo_lock_min``, ``run-servo_lock_s33`` and ``run-servo_lock_s34`` (230 intervals at 1 ms, ±2 ppm and random walk, by name), ``servo_lock_short_max`` and ``servo_lock_short_min`` in ``make test``, and ``servo_top_lock`` at the top level. The CI time is in the README.
     - ``servo_lock_short_max``, ``servo_lock_short_min`` and ``servo_top_lock`` passed, each locked after 9.00 intervals. The runs of 200 intervals after lock, by name, passed: ``servo_lock_max`` and ``servo_lock_min`` locked after 9.00 intervals with 74.3 / 234.7 ps and 72.2 / 148.7 ps RMS / peak, and ``top_servo_lock_max_long`` and ``top_servo_lock_min_long`` after 9.00 intervals with 74.2 / 167.6 ps and 71.7 / 168.3 ps. ``servo_lock_s33`` and ``servo_lock_s34`` were not run for this release.
   * - DR-12
     - A write-stall run longer than about 190 cycles filled a 2 KB write buffer and dropped bursts at ordinary refresh lengths.
     - medium
     - Write buffer of 8 KB (16 bursts, 1.9 us), stall model of 30 % of cycles drawn per cycle plus directed long stalls.
     - ``streamer_dr12_1us``, ``streamer_dr12_3us``
     - Both passed
   * - DR-13
     - The throughput target counted the invalid codes of the reinitialized first pulse and of gauge-edge bins, so it could never pass.
     - medium
     - Streamer-invalidated bins have their own trailer field and counters, and the target counts only them over four full pulses after one warm-up pulse.
     - ``top_throughput``, ``top_throughput_ideal``
     - Both passed, 0 streamer-invalidated bins over pulses 1 to 4 of ``top_throughput``
   * - DR-14
     - The reference edge was timestamped two cycles late and the PPS and launch words spent a register and a serializer word before the pin, so PPS out minus reference was +7.5 ns and every launch 16 bins late.
     - high
     - The internal input and output latencies are stated, two registers hold the external latencies, timestamps are corrected by the input total and the PPS and launch logic lead by the output total.
     - ``launch_grid``, ``pps_time``, ``ref_dac``, the launch and PPS edge checks of ``top_e2e``, and PPS out minus reference at the plant's pins with non-zero latencies in ``servo_lock_short_max`` and ``servo_lock_short_min``
     - All six passed
   * - R2-1
     - With the high-pass bypassed and strain rate selected, a steady Δ drove y into saturation after about 40,200 pulses, and strain rate (y minus old y) then read 0 while marked valid.
     - high
     - Strain rate is the unsaturated update minus the old y, so in bypass it always equals Δ. Only the value written to the record saturates.
     - ``strain_saturation``
     - Passed
   * - R2-2
     - A forward time step under one cycle moved a launch 1 ns early, within the old "less one cycle" allowance, so two full windows needed the same bin slot.
     - high
     - The skip rule compares in serializer bins: a grid point fewer than floor(8·P/addend) bins after the previous launch is skipped.
     - ``launch_fullwindow`` (1 ns forward step with back-to-back full windows)
     - Passed
   * - R2-3
     - A shorter period applied while a longer window was open made the next launch come before the old window closed, and the scheduler and the model could read the rule differently.
     - medium
     - The interval from launch n to launch n+1 uses pulse n's period. The new period first applies after the first pulse that uses the new set.
     - ``period_change``
     - Passed
   * - R2-4
     - A trace header could be written into a stalled trace that still owed samples and its trailer.
     - high
     - A trace starts only if the previous trailer is queued and the header fits, otherwise it is skipped and counted. The assertion requires closure before the next header.
     - ``hostbp``, ``top_hostbp``
     - Both passed
   * - R2-5
     - An old write's OKAY cleared the failed-write bit set by later drops of the same burst, so a record 17 pulses old was accepted as HIT.
     - high
     - A drop of a burst marks any older pending write of that burst as superseded, and a superseded write's OKAY leaves the bit set.
     - ``streamer_superseded``, ``streamer_superseded_aw``
     - Both passed
   * - R3-1
     - Two armings with identical stimulus gave different outputs, seen first in the bins whose gauge partner lay in bins 0 to 3 of the window.
     - low
     - The cause was the gauge bench: its wait before releasing reset raced the clock, so the second arming started one cycle later in the carrier period. The bench now waits on the falling edge and checks that both armings saw the same converter codes. No design change.
     - ``gauge_dr2``
     - Passed, identical converter codes in both armings
   * - R3-2
     - A pulse that changed the NCO increment, with its window less than about 53 cycles after its launch, gave the next pulse's first bins an unflagged phase-step error of up to 52 mrad, because the filters stream across the pulse boundary.
     - medium
     - For a pulse whose increment differs from the previous pulse's, bins 0 to 26 store zero samples, so the next pulse reports them faded and counts them.
     - ``nco_retune_off0``, ``nco_retune_off2``
     - Both passed, under the rule of R4-5
   * - R3-3
     - A launch whose window would overlap the previous one, reachable through a large addend or a commanded step, was ignored by the capture and stopped the simulation on an assertion.
     - medium
     - The capture refuses the launch, with no window, records or trace for it, and counts it (CNT_WIN_OVERLAP, IRQ WIN_OVERLAP). The next pulse's bins are SKIPPED, and the pulse after it is normal.
     - ``win_overlap``, ``win_pending``
     - Both passed
   * - R3-4
     - STATUS.STEP_BUSY was sampled in the setup cycle, so a CMD.STEP accepted while a servo step started was dropped by the time base.
     - medium
     - An accepted CMD.STEP is held until the time base takes it, and a servo step that meets a busy time base is held in one slot.
     - ``step_busy_hold``
     - Passed
   * - R3-5
     - A reference edge within three cycles of a step was timestamped partly in the old time scale.
     - medium
     - The timestamp uses the time of the edge's own cycle, so a step takes part in it exactly when it took effect at or before that cycle.
     - ``ref_step_edge``, ``servo_ts_carry``
     - Both passed
   * - R3-6
     - A step that arrived while the scheduler added periods for passed grid points was applied late, and the grid point decided then was skipped.
     - medium
     - The step is applied before the period added for a passed grid point, and a range check refuses a step that would overflow the countdown.
     - ``step_catchup``
     - Passed
   * - R3-7
     - A change of ADDEND, SER_LATENCY or DES_LATENCY while armed was not applied to the running countdown.
     - medium
     - Writes to these registers are refused with PSLVERR while the scheduler is armed or an ARM is in progress.
     - ``armed_latency``, ``regs_unit``
     - Both passed
   * - R4-1
     - After a 15 ns reference phase jump at +2 ppm the proportional term held the DAC word at its rail, and the integrator kept integrating, so the loop overshot by 1.3 ns when it came off the rail.
     - medium
     - Conditional integration: the integrator is held when the unsaturated word lies beyond a rail and the update would push it further.
     - ``servo_windup``
     - Passed, overshoot 0.312 ns against the bound of 0.709 ns
   * - R4-2
     - The reference returned after a holdover and was lost again before the acquisition pair was complete, and REF_LOST stayed 0.
     - medium
     - Missing intervals are counted during acquisition too, and the loss count enters holdover as it does from TRACK, with REF_LOST, the counter and the interrupt. This first held only while HOLDOVER was set, and R4-10 extends it to every acquisition.
     - ``servo_second_loss``, ``loop_ref_loss_twice``
     - Both passed
   * - R4-3
     - A commanded sub-second step or a write to REF_INTERVAL, SER_LATENCY, DES_LATENCY or ADDEND under a running loop was taken for a phase error, and an ADDEND write during a step with the scheduler disarmed made the step wrong.
     - medium
     - These writes are refused with PSLVERR and their reasons are kept in WRITE_REFUSAL. A whole-second step is taken under a running loop and leaves its lock and DAC word alone.
     - ``loop_write_rules``, ``loop_whole_step``, ``servo_whole_second``, ``regs_unit`` (the refusals and WRITE_REFUSAL), ``regs_top`` (the register's place and reset value only)
     - All five passed
   * - R4-4
     - A reference timestamp that arrived in the cycle of an interval end stopped the simulation on the servo's own step assertion.
     - low
     - The assertion was stricter than the specification and now follows the interval rule.
     - ``servo_edge_at_end``, ``servo_edge_before_end``
     - Both passed
   * - R4-5
     - After an NCO increment change, bins 0 to 26 stored zero samples even when the window started late enough for the filters to settle, so clean bins were reported faded.
     - low
     - Only the bins whose samples precede the filters' settling after the change (c_0 + 2b - 53 < c_N) get zero samples.
     - ``nco_retune_off0``, ``nco_retune_off2``, ``nco_retune_off60``, ``nco_retune_off120``
     - All four passed, with 26, 26, 11 and 0 bins zeroed at window offsets 0, 2, 60 and 120
   * - R4-6
     - A step request taken in the first three cycles after reset loaded a time behind the running one, so the time moved backward without a commanded step.
     - high
     - STEP_BUSY is 1 in the first three cycles after reset, and no step sequence starts before the addend has reached its last delay register.
     - ``make formal`` (``time_base``)
     - ``time_base`` passed
   * - R4-7
     - A step of nearly 10^9 ns taken close to a seconds rollover left the nanoseconds at 1,000,000,003.
     - high
     - The step sequence subtracts 10^9 up to twice and carries into the seconds.
     - ``make formal`` (``time_base``, ``time_base_prove``, ``time_base_exact``, with ``reach_rollover`` showing that a rollover is reached)
     - All three passed, and ``reach_rollover`` failed as it must
   * - R4-8
     - Back-to-back dropped write bursts could fill the failed-write map's four-entry update queue, whose bound rested on an assumption that drops are spaced apart.
     - medium
     - The write side starts a burst only 32 records after the previous one, so drops reach the map at least 32 cycles apart, with an assertion.
     - ``make formal`` (``map_queue``, unbounded, and ``order``, which proves the spacing of drops on the write side), ``streamer_dr3_awready``
     - ``map_queue``, ``order`` and ``streamer_dr3_awready`` passed
   * - R4-9
     - The formal harnesses read the RTL with SYNTHESIS defined, so none of the streamer's and the map's own assertions took part in the proofs.
     - medium
     - The formal scripts undefine SYNTHESIS, so the one-expression RTL assertions are proved with the harnesses.
     - ``make formal``
     - All 17 tasks passed. The model of ``order`` holds the 88 assertions of the streamer's own modules, and those of ``map_bit`` and ``map_queue`` hold the map's own 8. ``once`` holds none of them.
   * - R4-10
     - With the loop turned on and no reference, or after an out-of-range edge, the acquisition counted no missing intervals and REF_LOST never rose, so a dead reference input looked like a slow one.
     - medium
     - Missing intervals are counted in ACQ_WAIT and ACQ_SECOND whatever HOLDOVER is, the count is 0 when the loop becomes active, and reaching LOSS_COUNT enters HOLDOVER from any acquisition state.
     - ``servo_cold_loss``, ``servo_first_loss``, ``servo_track_loss``, ``servo_top_cold_loss``, ``servo_loss_at_end``
     - All five passed
   * - R4-11
     - A launch refused while the earlier window was open made no NCO increment load, so the next pulse stored zeros in its head bins and the pulse after that reported them faded.
     - high
     - Outside a window the capture announces the ring index of the latest launch, refused or not, so its increment loads in the first cycle after the window. The sample path section states which last bins of a window such a load reaches.
     - ``top_step_open_window_nco``, ``top_step_open_window_nco_phase``, ``win_pending_nco``
     - All three passed
   * - R4-12
     - An ARM took an acquisition sequence number of its own, so the first pulse after it expected a tag two above the last launch's while the record layout says that the number counts launches.
     - low
     - Only a launch advances the number, and an ARM rewrites the current entry with the number it holds.
     - ``top_step_open_window_arm_tag``, ``regs_unit``
     - Both passed
   * - R4-13
     - A step or resynchronization that started in the setup or access cycle of an accepted ADDEND write, or in the three cycles after it, predicted its load from the old addend. For the resynchronization after reset and an ADDEND_FRAC write set up in R + 3, the time moved back at J by 59 times the increase of the addend, with no step notice.
     - high
     - In its first two cycles a sequence compares the addend register and its three delay registers with the addend it sampled. On a difference it starts again with the same request once the addend has settled, and STEP_BUSY stays 1, so J comes up to five cycles later and the time stays exact.
     - ``make formal`` (``time_base``, ``time_base_prove``, ``time_base_exact``), ``addend_step_race``
     - ``time_base``, ``time_base_prove``, ``time_base_exact`` and ``addend_step_race`` passed
   * - DR-15
     - Chirp mode, P = 10 us, window 1,024 bins, COMP_BINS 64, ENABLE cleared after launch n. Capture, streamer and packer were idle about 2,700 cycles after c_0, while pulse n left the compressor only from about 3,260 to 5,310, so STATUS.IDLE rose early, a reset then lost trace n, and LAUNCH_MODE and H writes were taken while pulse n was inside.
     - high
     - STATUS.IDLE also waits for an empty compressor (input blocks, engines, output buffer and event queue), and LAUNCH_MODE and H writes are refused until then.
     - ``top_chirp_drain``, ``top_chirp_regs``, ``top_chirp_regs_idle_edge``
     - ``top_chirp_drain`` passed: 507 LAUNCH_MODE writes refused, STATUS.IDLE first read 1 569 cycles after the compressor's last output bin, the trace whole. ``top_chirp_regs`` and ``top_chirp_regs_idle_edge`` passed
   * - DR-16
     - P = 10 us, window 2,048 bins, an APPLY changes COMP_SET from A to B at launch n. Pulse n read H(A) until about 900 cycles after launch n + 1, when a rule like the matched filter's already let software write A, so bins 1,536 to 2,047 used new coefficients unflagged.
     - high
     - The compressor counts the pulses in flight on each set, from their bin 0 to their last H read. A write to a set of the next pulse, of the most recently launched pulse or of a pulse in flight is refused, and STATUS.COMP_BUSY shows the busy sets.
     - ``top_chirp_set_switch`` (writes to the old set on every cycle after the switch until one is taken, every bin of the last pulse on the old set compared), ``compress_set_switch``, ``regs_unit_comp_sets``
     - ``top_chirp_set_switch`` passed: 3,159 writes to the old set refused, the first taken 1,961 cycles after the old set's last input bin, and 0 of 2,048 bins of each pulse differing from the model of its own set. ``compress_set_switch`` passed
   * - DR-17
     - DAC_LATENCY 30 cycles against SER_LATENCY 3. The launch event left the scheduler only about 5 cycles ahead of the pin, so the chirp reached the modulator about 62 ns late, and in gate mode the carrier arrived after a 10 ns gate had closed.
     - high
     - The scheduler decides every launch 48 cycles ahead, which covers the generator's path and the largest DAC_LATENCY of 63 samples. The generator gets the launch at once and the gate and the capture 48 cycles later, in their release 1.0 cycles. DAC_LATENCY is refused while armed.
     - ``top_dac_chirp_lat_d0_s0``, ``top_dac_chirp_lat_d0_s255``, ``top_dac_chirp_lat_d63_s0``, ``top_dac_chirp_lat_d63_s255``, ``top_dac_gate``, ``launch_lead``
     - All four latency runs and ``top_dac_gate`` passed with a peak DAC error of 1 LSB, and the worst gate edge and chirp origin 187.5 ps before the grid time at their pins
   * - DR-18
     - A bin lit only in X with abs(X) = abs(Xp) = 1,000 LSB and 4 LSB of compressor error in quadrature gave an 8 mrad step error, against 4 mrad peak, where gate mode gives at most 1 mrad.
     - medium
     - The compressor's error before its last rounding is at most 1/16 LSB per part, so its output is within 0.5625 LSB of the exact value, and the word widths follow from that (see R5-3).
     - The ``compress_*`` runs against float64 and NumPy, ``chirp_phase``, ``chirp_throughput``
     - The twelve ``compress_*`` runs passed with a worst unclamped part of 0.5126 LSB, and ``chirp_phase`` gave 0.2515 mrad RMS and 1.2830 mrad peak
   * - DR-19
     - H built as the usual linear reversal conj(h[C-1-n]) with C = 64 put wrapped values in outputs 0 to 62, shifted every other bin by 63 places (23.6 m) and lost bins 449 to 511 of each block.
     - low
     - H = conj(DFT_1024(h padded with zeros)) in bit-reversed order, a circular reversal, stated with its scaling in the specification.
     - ``chirp_points`` (each scatterer's peak on its own bin), ``compress_impulse`` (an impulse at every block position)
     - ``chirp_points`` passed with 24 of 24 peaks on their own bin, and ``compress_impulse`` with 2,048 peaks at all 1,024 block positions
   * - R5-1
     - The word widths first written for the compressor rounded Z to 8 fraction bits ahead of the unscaled inverse FFT, which adds up to 1,024 of those rounding errors in every output, so about 0.2 % of the output parts were one step outside the 0.5625 LSB bound (worst 0.655 LSB in ``compress_longest``).
     - medium
     - Z and the inverse FFT keep 12 fraction bits (36-bit Z, 46-bit inverse parts), and the bound is stated for COMP_SHIFT from 16 to 31, below which the forward FFT's roundings can pass it with a full-range H (see R5-7).
     - The fourteen ``compress_*`` runs
     - All fourteen passed. Before the change the first twelve missed by one output step on about 0.2 % of parts
   * - R5-2
     - The specification gave the end of a drain of idle units as A + 513 and the cancel of a decided launch from the access cycle of the DISARM, while release 1.0 and this design give A + 514 and count from the cycle after the access cycle, where the command reaches the scheduler.
     - low
     - The specification now gives the cycles of the design, which are those of release 1.0 in gate mode.
     - ``top_chirp_regs_idle_edge``, ``top_chirp_disarm_cancel_edge``, ``top_chirp_disarm_cancel``, ``launch_cancel_edge``
     - All four passed
   * - R5-3
     - With the launch decided 48 cycles ahead, a step whose notice came before an ARM never reached the countdown, and a step checked within 48 cycles after a decision needed that launch's period, which was read only 5 cycles before the gate word.
     - high
     - The time base gives every step a notice 48 cycles ahead of its application, the scheduler holds a notice that comes before the countdown is loaded and hands it in at the ARM, and the period is read 53 cycles before the gate word. A step whose ``step_o`` comes 10 to 56 cycles after the ARM can still reach the countdown up to 47 cycles late (known issues).
     - ``launch_lead``, ``arm_held_step``, the release 1.0 runs of the timing and launch benches
     - ``launch_lead`` and ``arm_held_step`` passed, and so did the release 1.0 timing and launch runs. The exception is listed in the README's known issues
   * - R5-4
     - A launch taken straight after a pulse changed DAC_AMP for the previous pulse's last samples, because the generator's lanes read the amplitude of the newest launch.
     - medium
     - Each lane holds DAC_AMP from its own load.
     - ``top_dac_chirp_amp_d63_s0``, ``top_dac_chirp_amp_d0_s255``, ``top_dac_gate_amp_d63_s0``, ``top_dac_gate_amp_d0_s255``: two launches at the shortest period that APPLY allows, the second with another DAC_AMP (and CHIRP_F0 in chirp mode), every DAC sample against float64
     - All four passed, peak error 1 LSB
   * - R5-5
     - The compressor's four FFT engines, delay lines and macros advanced every cycle in gate mode too, where the architecture asks that the unit holds still. That cost power in the default mode and made every gate-mode top-level simulation about three times slower than in release 1.0.
     - medium
     - One clock enable from LAUNCH_MODE, taken at the end of even cycles with the parity from the capture, holds every register and memory access of the unit outside chirp mode, and the engines hold on their own run signal. H writes are still taken. Assertions check that nothing changes while the unit is held.
     - ``chirp_mode_switch`` (gate, chirp, gate, chirp with every trace against the model), ``compress_bypass``, the compressor's hold assertions in every run
     - Passed
   * - R5-6
     - With the enable of R5-5 following the mode alone, a change to gate mode right after the last output bin froze the inverse engines with the discarded second half of the last block inside them, because ``idle_o`` rises before that half has left.
     - medium
     - The enable stays set while the inverse engines still give output, at most 1,024 cycles after ``idle_o``, and an assertion checks that the unit stops only while it is empty.
     - ``compress_bypass``
     - Passed. It failed on the assertions of the engines before the fix
   * - R5-7
     - APPLY accepted COMP_SHIFT 10 to 15 in chirp mode, where the forward FFT's roundings and the twiddle error can take the compressor's output past its 0.5625 LSB bound with a full-range H.
     - medium
     - APPLY and ARM refuse COMP_SHIFT below 16 in chirp mode with the field range reason, as the other chirp field checks do. Gate mode accepts any value, as before.
     - ``compress_shift16`` and ``compress_shift31`` (full-scale input and full-range H at both ends of the accepted range, with the NumPy check), ``top_chirp_comp_shift`` (15 refused, 16 taken), ``top_chirp_apply_reject``, ``regs_unit_chirp_checks``
     - Passed. Worst unclamped part 0.5143 LSB at 16 and 0.5048 LSB at 31
   * - R5-8
     - ``chirp_guard`` re-armed with a T0 only 1,379 to 2,317 ns after the last launch, below the 4,096 ns lead that an ARM needs, so every re-ARM was refused and the chirp-mode refusal of a window inside its look-ahead and hop margin was never reached. With a 32-bin window the margin was also shorter than any re-ARM could reach.
     - low
     - The test uses a 1,024-bin window and places the re-ARM so that the new window starts in the last slot of the hop margin (refused) or in the first slot after it (taken), in chirp mode and at the same spacing in gate mode.
     - ``chirp_guard``
     - Passed
   * - R5-9
     - The specification said that a window refusal needs a fast addend or a commanded time step. A disarm and a re-ARM with a T0 close behind the last launch also reaches it, because an ARM needs T0 only 4,096 ns ahead.
     - low
     - The sample path and chirped launch sections name the re-ARM as a third way.
     - ``chirp_guard``
     - Passed

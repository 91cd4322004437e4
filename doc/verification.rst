Verification
============

The block has one transaction-level reference model in real arithmetic, written from the interface specification by engineers who did not read the RTL. Its scoreboard compares every trace, header and trailer at the top level. The phase demodulator, the state streamer and the PPS servo with the time base also have testbenches of their own, because their corner cases are hard to reach from the ports or need long runs. Everything else is verified at the top level. Every test is self-checking, runs on a fixed seed from a random initial state (``+verilator+rand+reset+2``) with assertions enabled, and ends with ``TEST PASSED`` or ``TEST FAILED``. ``make test`` runs them all and prints one line per run and a closing count.

Testbenches
-----------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Testbench
     - Contents
   * - ``tb_top``
     - The top-level environment: backscatter synthesizer, converter model with test patterns, AXI4 memory model with random latency, write stalls, error injection, a protocol checker and an out-of-area check, AXI4-Stream sink with random TREADY and a frame parser, APB4 driver, serializer and deserializer models with non-zero latencies, the reference model and the scoreboard.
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

Runs
----

The runs and what each one checks are listed below. A run marked as a known issue is reported by ``make test`` but does not fail it, and the README lists it with its reason.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Run
     - Checks
   * - ``top_smoke``, ``top_e2e``
     - Pulses of a few thousand bins from ADC samples through the AXI memory to the trace stream with the free-running time base: every sample, header field, trailer count, written record, launch edge and PPS edge against the reference model.
   * - ``top_phase``
     - Phase steps against float64 on the same ADC samples, bins above the fading threshold, with the NumPy check ``check_phase.py`` on the exported stimulus. It prints the RMS and peak error against the 1 mrad and 4 mrad targets.
   * - ``top_throughput``
     - Four full 131,072-bin pulses after the reinitialized first pulse, read latency uniform from 200 ns to 1.5 us, write channel stalled on 30 % of cycles: zero streamer-invalidated bins in every trailer.
   * - ``top_throughput_ideal``
     - An ideal memory with L = 1: gauge-edge bins are counted as other invalid, never as streamer-invalidated.
   * - ``top_dr1``
     - 10 us period with strain tones: the recovered tone against the injected one and each trace's bin-0 delay after its launch edge.
   * - ``top_dr2_l8``, ``top_dr2_l64``, ``gauge_dr2``
     - A latency burst next to a strain tone with L = 8 and 64, and faded bins: every unflagged output equals the run without the burst.
   * - ``top_dr6``
     - Reset in mid-traffic with the partner models reset, drain then reset, an APB access in the first cycle after reset.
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
     - The streamer alone: order and exactly-once over random pulses, latency bursts, DR-3, DR-12, superseded writes, R errors, reinitialized pulses, drain, reset in mid-traffic, write data before the address, throughput over four full pulses, random stress, and the cases found by the protocol models.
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
     - Reset values, access types, write masks, PSTRB, PSLVERR on unmapped and misaligned addresses, W1C, counters, the APPLY and ARM pipeline, the ring, and an access in the first cycle after reset.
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
     - At the top level: the header flags and servo counters through a reference loss at 100 us, and lock within 30 intervals at 1 ms with traces flowing.
   * - ``step_busy_hold``, ``ref_step_edge``, ``step_catchup``, ``armed_latency``, ``launch_residual``
     - A CMD.STEP held until the time base takes it, reference edges placed around a step, a step while the scheduler catches up, latency and addend writes refused while armed and applied when disarmed, and the launch residual on every launch.
   * - ``top_random_cfg``, ``top_random_cfg_b``, ``top_midtrace``, ``top_hostbp_select``
     - Random selection, averaging, gauge, output mode and high-pass settings at every pulse boundary, configuration changes written mid-trace (including the period), and host backpressure with a selection, with every trace scoreboarded.
   * - ``top_counters``, ``top_irq``, ``servo_top_irq``, ``win_pending_irq``
     - Every counter against the model's count with traffic and injected errors, and every interrupt raised, masked, cleared and raised again with ``irq_o``: ``top_irq`` for 17 sources, ``servo_top_irq`` for the servo's nine (shaped, doubled, late and missing reference edges and a reference loss with relock) and ``win_pending_irq`` for WIN_OVERLAP.
   * - ``top_reset_select``, ``top_reset_early_access``
     - Reset in mid-traffic with a selection on and the partners reset too, and an APB access set up in the first cycle after reset.
   * - ``win_overlap``, ``win_pending``, ``nco_retune_off0``, ``nco_retune_off2``
     - A launch whose window would overlap the previous one, refused and counted, and an NCO increment change with the window at the smallest offsets, with the head bins flagged.

Protocol models and formal
--------------------------

``make model`` runs the two Murphi models of the streamer protocol (it needs the Debian package rumur and is not part of continuous integration). ``make formal`` runs the SymbiYosys proofs of the state streamer, its failed-write map and the time base, at small sizes set by parameters of the same RTL. The map's queue bound is proved unbounded by k-induction, and the other tasks are bounded, with each depth stated. A task that fails, stays undecided, times out or leaves no result fails the target. Every proved property also runs in simulation as a concurrent assertion, in the streamer's RTL and, for the time base, in ``dv/sva/jd_time_base_sva.sv``, which the servo, timing and top-level benches bind to ``jd_time_base``. The streamer model section of the design document gives the sizes, properties, engines, depths, results and times.

Mutants
-------

``make mutants`` applies the rows of ``dv/mutants.tsv``, deliberate one-line test bugs, to copies of the tree and runs the test named in each row. ``dv/mutants.rst`` describes the table and its rules.

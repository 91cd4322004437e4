PPS servo design
================

The servo is a chain of four units behind the front end described in the timing design. Each unit is a pipeline with a fixed latency, so the latencies in the interface specification are sums of stage counts, and every wide add sits alone in its stage.

=====================  ========================================================================
Module                 Function
=====================  ========================================================================
``jd_servo_edge``      Edge, glitch filter, timestamp and the timestamp's reference phase
``jd_servo_error``     Phase error, saturation, lock, window and range tests, step amount
``jd_servo_fsm``       Loop states, interval bookkeeping, flags, events and the step command
``jd_servo_word``      Pair difference, gain products, integrator, DAC word, average, DAC sharing
``jd_servo_mul``       One gain product with rounding and saturation, used twice
``jd_servo_dac``       DAC serial frame
=====================  ========================================================================

Phase without a divider
-----------------------

The phase error needs the timestamp modulo REF_INTERVAL. Rather than reduce a 78-bit time, the front end snaps ``ref_phase_*`` in the same cycle as the time and applies the same latency correction to it, with one conditional add or subtract of R to bring it back into range. ``jd_servo_error`` then needs only a compare with H and a 31-bit subtract to pick the nearest boundary. The pair difference in acquisition is wrapped the same way, with R·2^15 and R·2^16 formed by wiring.

Pipeline
--------

In the table, t is the cycle in which ``ts_new`` pulses and k = t + 4 is the cycle in which the state machine's operation reaches ``jd_servo_word``.

=========  ==============================================================================
Cycle      Work
=========  ==============================================================================
t + 1      Phase compared with H, and phase minus R
t + 2      Nearest boundary selected, error in 31 bits of ns and 32 bits of fraction
t + 3      Saturation, lock and window compares, step amount; state machine decides
t + 4      Flags, events, PHASE_ERR and the step command registered
k + 1      Pair difference (48 bits)
k + 2      Wrap compares, difference plus and minus R·2^16 in parallel
k + 3      Operand selected and saturated to 32 bits, gains loaded
k + 4      Two 16 x 16 partial products per multiplier
k + 5      Partial products added (32 bits)
k + 6      Arithmetic shift by the programmed amount, rounding bit kept
k + 7      Rounding bit added
k + 8      Product saturated to 38 bits
k + 9      Integrator minus the integral term
k + 10     Integrator clamped
k + 11     Integrator minus the proportional term
k + 12     Word clamped to 20 bits and offered to the DAC
k + 13     Word minus average
k + 14     Shifted by AVG_LOG2
k + 15     Average updated
=========  ==============================================================================

The 16 x 32 products are split into a 16 x 16 unsigned low product and a 16 x 16 signed high product. At the slow corner a 16 x 16 multiply takes about 1.5 ns, which leaves no room for the add, so the sum has its own stage. The high product fits 32 bits because the gain is below 2^16. The integral and proportional terms have their own multipliers, so both are ready in the same cycle. In acquisition the integral multiplier takes FREQ_GAIN and the pair difference, and the proportional gain is forced to 0.

Synthesized alone with ``JD_DESIGN=jd_pps_servo make synth``, the servo meets 1.875 ns at the slow corner with 225 ps of setup slack, before placement. The worst path is the rounding increment of a gain product.

Timestamps are at least eight cycles apart and interval ends at least 533 cycles apart, while the integrator is read at k + 8 and written at k + 9, so two operations never overlap. An assertion checks that a seed or a holdover load never meets an operation in flight.

Word widths
-----------

=====================  ======  ========================================================================
Quantity               Bits    Reason
=====================  ======  ========================================================================
Phase error e          63      31-bit signed ns and 32-bit fraction, the full ±R/2 at 2^-32 ns
E16                    47      e at 2^-16 ns without saturation, for the window, lock and pair tests
e32                    32      ±32.768 µs at 2^-16 ns, well past any tracking error
Gain product           48      16-bit gain times 32-bit error, exact
Term                   38      In 2^-8 LSB, so ±2^29 LSB, more than the DAC range in both directions
Integrator I           36      20-bit DAC word with 16 fraction bits
Average                36      20-bit DAC word with 16 fraction bits
=====================  ======  ========================================================================

The terms are in 2^-8 LSB and the integrator in 2^-16 LSB, so the terms enter the integrator shifted left by 8. The 2^-8 unit keeps the 16-bit gains within range for intervals from about 2 µs to beyond 1 s with the shift alone. Saturating a term at 38 bits never changes a result, because any term that large drives the integrator or the word to its clamp anyway. The integrator is clamped to the DAC range, so it cannot wind up.

State machine
-------------

``jd_servo_fsm`` handles an interval end before a timestamp in the same cycle, which makes the rule that a timestamp arriving with an interval end belongs to the next interval fall out of the order of two blocks of code. The interval end is detected from ``ref_phase_ns_i`` crossing H and delayed by three cycles so that it meets the timestamps at the same stage. The wait after the step is a counter from the step command, compared with 3·64 + 3 cycles.

Assertions check that a step is only commanded on the move from ACQ_SECOND to STEP, that STEP never commands a second step, that no step is commanded while LOCKED, that the flags match the state, that missing intervals are only counted in TRACK and LOCKED, and that the average stays within the DAC range.

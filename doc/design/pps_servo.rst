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
``jd_servo_mul``       Gain product with rounding and saturation, shared by both terms
``jd_servo_dac``       DAC serial frame
=====================  ========================================================================

Phase without a divider
-----------------------

The phase error needs the timestamp modulo REF_INTERVAL. Rather than reduce a 78-bit time, the front end snaps ``ref_phase_*`` in the same cycle as the time and applies the same latency correction to it, with one conditional add or subtract of R to bring it back into range. ``jd_servo_error`` then needs only a compare with H and a 31-bit subtract to pick the nearest boundary. The pair difference in acquisition is wrapped the same way, with R·2^15 and R·2^16 formed by wiring.

Pipeline
--------

In the table, t is the cycle in which ``ts_new`` pulses and k = t + 4 is the cycle in which the state machine's operation reaches ``jd_servo_word``. Each entry is the cycle in which a result is first available in its register.

=========  ========================================================================================
Cycle      Work
=========  ========================================================================================
t + 1      Phase compared with H, and phase minus R
t + 2      Nearest boundary selected, error in 31 bits of ns and 32 bits of fraction
t + 3      Saturation, lock and window compares, step amount; state machine decides
t + 4 = k  Flags, events, PHASE_ERR and the step command registered, pair difference (48 bits), proportional product requested
k + 1      Low partial product of the proportional term, wrap compares, difference moved by R·2^16 toward 0
k + 2      High partial product, operand selected and saturated to 32 bits, integral product requested
k + 3      Proportional partial products added, integral low partial product
k + 4      Proportional shift, integral high partial product
k + 5      Proportional rounding bit added, integral partial products added
k + 6      Proportional term saturated to 38 bits, integral shift
k + 7      Proportional term held, integral rounding bit added
k + 8      Integral term saturated to 38 bits, I - 256·p of the integrator before the update
k + 9      Integrator minus the integral term, anti-windup test on I - 256·p
k + 10     Integrator clamped, or held by the anti-windup test
k + 11     Integrator minus the proportional term
k + 12     Word clamped to 20 bits and offered to the DAC
k + 13     Word minus average
k + 14     Shifted by AVG_LOG2
k + 15     Average updated
=========  ========================================================================================

One multiplier serves both terms. It forms a 17 x 17 signed product per cycle, the unsigned low half of the 32-bit operand first and the signed high half in the next cycle, so a 16 x 32 product takes two cycles and requests must be at least two cycles apart. The partial products are added, shifted, rounded and saturated in four more stages, with the shift amount carried along. The proportional product is requested in cycle k - 1 from the error that the state machine is deciding on, for every timestamp, because it must be ready before the integrator is updated. It is kept only when the decision is a loop update, and is 0 after a frequency correction. Timestamps are at least eight cycles apart, so a proportional request never meets the integral request of the previous operation, which comes in cycle k + 1. The pair difference is formed from the same early error, which frees the cycle that the second half product costs. At the slow corner a 16 x 16 multiply takes about 1.5 ns, so the multiplier has registered inputs and its output is added in its own stage.

Synthesized alone with ``JD_DESIGN=jd_pps_servo make synth``, the servo has 22,523 cells (28,522 with a multiplier per term) and meets 1.875 ns at the slow corner with 571.4 ps of setup slack before placement, with 30.8 ps of hold slack at the fast corner. The shared multiplier takes 3,233 cells, and the largest unit is now the timestamp front end.

Timestamps are at least eight cycles apart and interval ends at least 533 cycles apart, while the integrator is read at k + 8 and written at k + 9, so two operations never overlap. An assertion checks that a seed or a holdover load never meets an operation in flight.

One 48-bit subtractor takes a term from the integrator in every cycle: the integral term when it is ready and the proportional term otherwise. It therefore gives u of the integrator before the update in cycle k + 8, the new integrator in cycle k + 9 and the word sum of the new integrator in cycle k + 11. The anti-windup test registers whether u lies above the DAC range or below 0, and the integrator update is dropped when u lies above and the integral term is negative, or below and the term is positive. The pair difference is wrapped with one adder as well, because a positive difference can only be too high and a negative one only too low.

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

The terms are in 2^-8 LSB and the integrator in 2^-16 LSB, so the terms enter the integrator shifted left by 8. The 2^-8 unit keeps the 16-bit gains within range for intervals from about 2 µs to beyond 1 s with the shift alone. Saturating a term at 38 bits never changes a result, because any term that large drives the integrator or the word to its clamp anyway, and it leaves the sign of u unchanged. The integrator is clamped to the DAC range, and it stops integrating toward a limit that the proportional term alone already drives the word to.

State machine
-------------

``jd_servo_fsm`` handles an interval end before a timestamp in the same cycle, which makes the rule that a timestamp arriving with an interval end belongs to the next interval fall out of the order of two blocks of code. The interval end is detected from ``ref_phase_ns_i`` crossing H and delayed by three cycles so that it meets the timestamps at the same stage. The wait after the step is a counter from the step command, compared with 3·64 + 3 cycles.

The state and the outputs that the state machine builds are held in one ``servo_fsm_t`` value. Two functions on that value carry the work shared between states: taking the first edge of an interval in TRACK and LOCKED (doubled test, seen mark, missing count cleared, phase error taken, reacquisition when out of range), and counting a missing interval with the entry into holdover. The second is also called at every interval end of ACQ_WAIT and ACQ_SECOND, whatever HOLDOVER is, so a reference that is dead from the start, or lost after an out-of-range timestamp or a short return, reaches holdover the same way. The count is cleared on the move from OFF to ACQ_WAIT and by every used timestamp. A loss in acquisition meets no operation in flight, because a frequency correction is followed by STEP and an out-of-range timestamp makes no loop update, and a loss at the first interval end after activation comes at least one cycle after the seed, which has already loaded the average that the holdover reads.

Assertions check that a step is only commanded on the move from ACQ_SECOND to STEP, that STEP never commands a second step, that no step is commanded while LOCKED, that the flags match the state, that missing intervals are only counted in TRACK, LOCKED, ACQ_WAIT and ACQ_SECOND and always at an interval end of ACQ_WAIT and ACQ_SECOND, never at one of ACQ_FIRST, that the count is 0 after activation, after every timestamp used in acquisition or holdover and throughout STEP, that a loss in acquisition always sets REF_LOST when the count is reached (unless a timestamp in the same cycle returns the reference), and that the average stays within the DAC range. In ``jd_servo_word`` they check that the two product requests never meet, that a product is ready when the pipeline takes it, that the integrator holds when the anti-windup test applies, and that the test never holds a frequency correction.

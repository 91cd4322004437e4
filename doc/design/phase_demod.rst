Phase demodulator design
========================

The phase demodulator is one pipeline of 40 stages that accepts a bin on any cycle, provided that bins are never on consecutive cycles. Every stage is a register, so a bin leaves exactly 40 cycles after it entered and nothing in the unit can stall. The arithmetic works at one bin per cycle except the CORDIC, which is folded over the two cycles of a bin slot. The port behaviour is in the interface specification, and this page describes how the unit reaches it.

Pipeline
--------

The table gives the register that holds a bin in each cycle after its ``dc_i`` beat, with the work done in the stage that loads it.

==============  ========  ==============================================================================
Register        Cycle     Work
==============  ========  ==============================================================================
in_q            1         Input register, drives ``rec_req_o``
delay_q         2 to 9    Delay line of RecReadLatency stages, so the samples meet ``rec_rsp_i``
meet_q          10        Current and previous samples, and the held fields are written to the store
partial_q       11        Sixteen partial products, 15 x 7 bits and 15 x 9 bits
product_q       12        Eight 30-bit products
pair_q          13        Four 31-bit sums, real and imaginary for each polarization
sum_q           14        Re z and Im z, 32-bit
abs_q           15        Absolute values (31-bit), signs, fold into the right half-plane
coarse_q        16        Leading zero bytes of abs(Re) OR abs(Im), shift by 0, 8, 16 or 24
load_q          17        Leading zero bits within the top byte, shift, 18-bit inputs to the CORDIC
cordic_q[0..7]  18 to 33  Sixteen micro-rotations, two per stage, one per cycle
gain_q          34        Step rounded to 16 bits, the real-axis cases, gain correction partial products
scaled_q        35        Magnitude with the CORDIC gain removed, 24-bit
mag_q           36        ``mag`` and ``mag_exp``
level_q         37        mag·2^(mag_exp+16) as a 48-bit word
compare_q       38        Upper and lower 24-bit halves compared with FADE_THRESH·2^16
fade_q, held_q  39        Fade decision, and the held fields read back from the store
dm_o            40        Phase accumulation, output bin and new record
==============  ========  ==============================================================================

Every multiply is split over two stages and no stage holds more than one carry-propagate add of 32 bits. The widest adds are the 32-bit sum of both polarizations, the 32-bit negation in abs_q, the 32-bit sum of the gain partial products and the 32-bit phase accumulation.

Held fields
~~~~~~~~~~~

Most of a bin's fields are not needed by the arithmetic. They are written at cycle 10 into a store of 16 entries of 148 bits (header, ovr, status, current samples, record phase and hp), and read back at cycle 38 by an index that travels with the bin. This replaces about 30 pipeline copies of those fields. Because bins arrive at most every second cycle, an entry is reused 32 cycles or more after it was written, and a bin is read back 28 cycles after it was written, so an entry is never overwritten before it is read. The store is 2,368 bits of flip-flops, below the size that needs a macro. An assertion checks that no more than 16 bins are held at once.

Ring entry
~~~~~~~~~~

FADE_THRESH is latched in the cycle in which the pulse's first bin moves into level_q, and the pulse's tag in the cycle in which the bin moves into fade_q. Each value is taken exactly where its stage starts to use it, so the last bins of one pulse and the first bins of the next can be in the pipeline at once.

Word widths
-----------

===============================  =========  ==============================================================
Quantity                         Width      Reason
===============================  =========  ==============================================================
Samples X, Y, Xp, Yp             15 signed  Record format
Partial product, upper           22 signed  15-bit sample times the upper 7 bits of the previous sample
Partial product, lower           24 signed  15-bit sample times the lower 8 bits, as a non-negative 9-bit value
Product                          30 signed  Largest is (-2^14)·(-2^14) = 2^28
Sum per polarization             31 signed  Two products
Re z, Im z                       32 signed  Four products, within ±2^30
Absolute value                   31         abs(Re) and abs(Im) are at most 2^30
CORDIC input                     18         The larger of abs(Re) and abs(Im) has its top bit set
CORDIC x, y                      25 signed  18 bits, 4 guard bits, growth of sqrt(2)·1.647 and a sign
CORDIC angle                     22         2π = 2^22, wraps
Magnitude after gain correction  24         Between 2^21 and 2^22.5
===============================  =========  ==============================================================

Normalization
~~~~~~~~~~~~~

Both parts of z are shifted left by the same count, the number of leading zeros of abs(Re) OR abs(Im) in 32 bits, and the top 18 bits are kept. This keeps the angle and puts the larger part between 2^17 and 2^18. Small values are shifted without loss, and only values of more than 18 significant bits lose their low bits. The count is split into a byte stage and a bit stage to avoid a 32-bit priority encoder and a full barrel shifter in one cycle. When z is in the left half-plane, both parts are negated first and the angle starts at π.

CORDIC
------

The CORDIC runs in vectoring mode. Iteration i, for i from 0 to 15, rotates (x, y) by ±atan(2^-i) toward the positive real axis and adds the angle to a 22-bit accumulator. The shifts are arithmetic, so they truncate toward minus infinity. The angle table holds round(2^22·atan(2^-i)/2π).

Stage s performs iterations 2s and 2s+1 with one set of adders. In its first cycle it takes the vector from stage s-1 and applies iteration 2s. In its second cycle it applies iteration 2s+1 to its own register, and the next stage takes the result in the following cycle. A multiplexer in front of the shifters selects the shift and the table entry. A new vector can enter stage s only after two cycles, which the spacing of the bin stream guarantees, and an assertion checks that a stage is never fed while it is busy.

The step is the accumulated angle rounded to 16 bits by adding 2^5 and dropping the low 6 bits, which wraps naturally. When Im z is exactly 0 the step is forced to 0 or 0x8000, so a step of ±π does not depend on the residual of the last iteration.

The magnitude is the final x times round(2^16/1.64676) = 39797, computed as two partial products with the upper and lower byte of the constant and summed in the next stage. Its leading one is at bit 22, 21 or, after rounding, 20, which selects the 16 bits of ``mag`` and the exponent, 17, 16 or 15 minus the normalization count.

Accuracy
~~~~~~~~

The step error is bounded by the sum of five terms.

===============================================================  ================
Source                                                           Bound (rad)
===============================================================  ================
Residual after 16 iterations, atan(2^-15)                        3.05·10^-5
18-bit inputs, sqrt(2)·2^-17                                     1.08·10^-5
Truncation in the datapath, 16 iterations with 4 guard bits      1.08·10^-5
Angle table, 16 half LSBs of 2π/2^22                             1.20·10^-5
Rounding to 16 bits, π/2^16                                      4.79·10^-5
Total                                                            1.12·10^-4
===============================================================  ================

The relative magnitude error is bounded by the truncation of ``mag`` to 16 bits (3.05·10^-5), the inputs (1.08·10^-5), the datapath (1.08·10^-5), the rounded inverse gain (1.8·10^-6) and the truncated gain products (1·10^-6), 6·10^-5 in total. Both bounds are far inside the phase accuracy that the requirements set for the whole sample path (1 mrad RMS and 4 mrad peak).

Error of the stored samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bounds above compare the step with the angle of z formed from the 15-bit samples. Against a float64 sample path the samples themselves are in error, because every component is rounded to its LSB at the downconverter output, and the roundings of the mixer and both half-bands reach it through the filters. If each component is within d LSB of its exact value, the error of z is at most 2d(\|v\| + \|vp\|), where \|v\| = sqrt(\|X\|² + \|Y\|²) is the magnitude of the current samples over both polarizations and \|vp\| that of the previous samples. The step error from the samples is therefore at most 2d(\|v\| + \|vp\|)/\|z\|. Both samples are 15-bit words, the current one at the downconverter output and the previous one in the record, so d is at least 0.5 LSB whatever the internal widths.

While a bin keeps its polarization state from pulse to pulse, \|z\| is close to \|v\|·\|vp\| and the bound becomes 2d(1/\|v\| + 1/\|vp\|). With d = 0.5 it stays within 3.888 mrad, the 4 mrad peak less the demodulator's 1.12·10^-4 rad, when both samples are above 515 LSB. When the polarization states of the two pulses differ, \|z\| can be a small fraction of \|v\|·\|vp\|. FADE_THRESH compares \|z\| alone, so it can then pass a bin whose step error is several mrad. For the 4 mrad peak to hold on every bin above the threshold, FADE_THRESH must be at least 2d(\|v\| + \|vp\|)/3.888 mrad for the largest samples that you expect. With every component at full scale (\|v\| = \|vp\| = 32,766) and d = 0.5 this is 16,854,939 (0x0101_2F9B). Note that this is a lower limit, because the earlier roundings make d larger than 0.5 LSB.

Fade comparison
---------------

``mag`` has its top bit set, and ``mag_exp`` runs from -16 to 15, so mag·2^(mag_exp+16) is an integer of at most 48 bits. The shift count mag_exp+16 is ``mag_exp`` with its sign bit inverted. The word is compared with FADE_THRESH·2^16 in two 24-bit halves in one stage, and the halves are combined in the next. A bin with z = 0 is faded whatever the threshold.

Assertions
----------

The unit carries concurrent assertions, which are compiled out for synthesis. They check that:

* the input is never valid on consecutive cycles, has one sop per pulse at bin 0 and ascending bins
* every record response arrives exactly RecReadLatency cycles after its request, and at no other cycle
* the output is never valid on consecutive cycles, has one sop per pulse and ascending bins, and ``mag`` is normalized
* no CORDIC stage is fed while it is busy
* the corrected magnitude has its leading one at bit 20, 21 or 22
* no more than 16 bins are held in the store

Verification
------------

The unit has its own testbench. A driver sends random pulses, with random gaps and random ring entries, and a record responder answers each request after RecReadLatency cycles with a random record and a status drawn from HIT, LATE, SKIPPED, STALE, RERR and REINIT. A reference model in real arithmetic computes z from the samples and checks every output field against the rules of the interface specification. It checks the step against atan2 within 1.12·10^-4 rad, the magnitude within 6·10^-5, the fade decision both against the reported magnitude and against the exact ``|z|`` outside the tolerance band, the phase accumulation exactly, every record field, and the latencies of 1 and 40 cycles. The random runs also reset the unit in mid-traffic and send a bin in the first cycle after the reset. The corner run covers steps of exactly ±π and next to them, bins faded to zero in both polarizations, magnitudes at and around the threshold, the largest and smallest magnitudes, phase wraps across 2^32 in both directions, and every non-HIT status.

====================  ============  =====================  ======================  =================
Run                   Bins checked  Step error, RMS        Step error, peak        Magnitude, peak
====================  ============  =====================  ======================  =================
demod_corners         403           0.019 mrad             0.077 mrad              3.0·10^-5
demod_random          4,360         0.033 mrad             0.082 mrad              3.0·10^-5
demod_random_seed2    5,259         0.032 mrad             0.079 mrad              3.3·10^-5
====================  ============  =====================  ======================  =================

Each row is measured by ``make run-<name>`` and is part of ``make test``. These figures compare the step with atan2 of the same z. The requirement on phase accuracy is measured on ADC samples through the whole sample path by the top-level phase test.

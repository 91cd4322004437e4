Chirp generator design
======================

The chirp generator drives ``aom_dac_o`` with two DAC samples per cycle. It takes each launch from the scheduler 48 cycles before the launch's gate word leaves, works out in which cycle and lane the waveform starts, and then runs one phase accumulator per lane that holds the chirp phase exactly in units of 2^-48 cycles. Each lane adds the NCO phase of the downconverter, taken 20 cycles earlier, looks the cosine up in a quarter-wave table with a first-order correction, scales it by DAC_AMP and rounds. The waveform, its origin and its tolerance are specified in the interface specification (chirped launch and pulse compression, transmitted waveform).

Structure
---------

==================  ==================================================================================
Module              Contents
==================  ==================================================================================
jd_chirp_gen        Launch register, start countdown, sample count, start values of the accumulators
jd_chirp_lane       Phase accumulator, carrier delay, phase sum, cosine, amplitude and output of one lane
jd_chirp_cos_table  Generated quarter-wave table, 256 entries of a 17-bit cosine and a 12-bit slope
jd_chirp_pkg        Widths, pipeline offsets and the state type
==================  ==================================================================================

The table is written by ``rtl/gen/gen_chirp_cos_table.py``, and you regenerate it with ``python3 rtl/gen/gen_chirp_cos_table.py rtl/jd_chirp_cos_table.sv``. It is held as two ROMs of 128 words of 29 bits (3,712 bits each), because the synthesis flow refuses an inferred memory over 4,096 bits.

The generator reuses ``jd_dc_mul`` of the downconverter for its eight multipliers, six in ``jd_chirp_gen`` and two in each lane, so every product takes two stages.

Phase accumulator
-----------------

Let g be the cycle of ``gen_launch_i``, so that c_L = g + 48. The origin lies R = 384 + j + SER_LATENCY - 4·DAC_LATENCY positions after 8g, from 132 to 646. The first sample is the first lane position at or after the origin, at 8g + R + u, where u = (-(j + SER_LATENCY)) mod 4 is the origin's place inside that sample. Its cycle is c_s = g + (R + u)/8 and its lane is bit 2 of R + u.

Write a for the distance of a sample from the origin in positions, so a = 4n + u for the n-th sample of the pulse and τ = a/4. In units of 2^-48 cycles the chirp phase of that sample is

::

   P(a) = 2^14·CHIRP_F0·a + 8·CHIRP_RATE·a²   (mod 2^48)

which is an integer for every a, so an accumulator of 48 bits is exact and never drifts. Each lane steps by two samples per cycle (a grows by 8), so each lane keeps its phase P(a) and its step D(a) = P(a + 8) - P(a) = 2^17·CHIRP_F0 + 128·CHIRP_RATE·(a + 4), and adds 1024·CHIRP_RATE to the step every cycle. Gate mode loads zero for CHIRP_F0 and CHIRP_RATE, so both accumulators hold zero and only the carrier remains.

Two start values are needed, the even one (P(u), D(u)) and the odd one (P(u + 4), D(u + 4)). They depend on u only, never on the lane of the first sample. When the first sample falls on lane 0, lane 0 loads the even values and lane 1 the odd values in the same cycle. When it falls on lane 1, lane 1 loads the even values and lane 0 loads the odd values one cycle later, because lane 0 of the first cycle carries no sample. The products CHIRP_F0·u, CHIRP_F0·(u + 4), CHIRP_RATE·u², CHIRP_RATE·(u + 4)², CHIRP_RATE·(u + 4) and CHIRP_RATE·(u + 8) are formed by six multipliers with a 7-bit factor that is decoded from u.

Every 48-bit add is split into two 24-bit halves. The lower half of the accumulator is added in one cycle and its carry is registered, and the upper half is added one cycle later with that carry, so the upper half always trails the lower half by one cycle. The upper half is loaded one cycle after the lower half to match. The phase sum uses only the upper 22 bits, so it reads the upper half as soon as it is complete. The start values are formed the same way, lower halves first.

Timing
------

The start of a launch is fixed relative to g, and the first sample can come as early as g + 16 (DAC_LATENCY 63, SER_LATENCY 0, j 0).

======  ================================================================================
Cycle   Step
======  ================================================================================
g       Launch taken, ring entry and latencies registered
g+1     R + u formed, countdown loaded with (R + u)/8 - 12
g+3     Products of the start values
g+4     Lower halves of the start values
g+5     Upper halves of the start values
c_s-10  Lower halves loaded into the lane of the first sample (g + 6 at the earliest)
======  ================================================================================

Every sample then passes through the same lane pipeline, given here for the sample that leaves in cycle c.

======  ================================================================================
Cycle   Register contents
======  ================================================================================
c-9     Lower half of the chirp phase, sample flag
c-8     Upper half of the chirp phase, carrier phase θ(c - 20) after five delay registers
c-7     Sum of the upper 22 bits of both phases (2^-22 cycles)
c-6     Table value and slope, offset from the entry's centre, quadrant signs
c-4     Slope times offset (two multiplier stages)
c-3     Corrected cosine in 2^-18 of full scale, amplitude with the quadrant's sign
c-1     Amplitude product (two multiplier stages)
c       Rounded sample on ``aom_dac_o``, 0 without a sample flag
======  ================================================================================

The downconverter gives the phase of port cycle c in cycle c + 7 (see the sample path design), so the carrier phase for the sample of cycle c arrives in cycle c - 13 and five registers bring it to the phase sum.

Cosine
------

The 22-bit phase is split into a quadrant (2 bits), a table address (8 bits) and an offset (12 bits). The table holds cos(2π(i + 0.5)/1,024) scaled by 2^16 and the slope 2π·sin(2π(i + 0.5)/1,024) scaled by 2^9, sampled half a step off zero, so the odd quadrants read the table at the inverted address and get sine and cosine swapped without an extra entry. The offset from the entry's centre is the lower 12 bits with the top bit inverted, a signed number from -2,048 to 2,047. The lane adds or subtracts slope times offset to the value (first-order Taylor term), and applies the quadrant's sign to the amplitude instead of the level, which saves a negation in the data path.

The error budget at DAC_AMP 8,191 is below.

=================================================================  ===========
Source                                                             Bound (LSB)
=================================================================  ===========
Cosine level over all 2^22 phases (table, second-order term, cut)  0.127
Truncation of both phases to 2^-22 cycles                          0.025
Final rounding                                                     0.5
=================================================================  ===========

The sample before its final rounding is within 0.16 LSB of DAC_AMP·cos of the exact phase, so every sample is within 1 LSB of the rounded float64 value, inside the specified 2 LSB.

Launch control
--------------

The generator is idle, waiting for the start, or sending. A launch is taken only when the generator is idle. A second launch that arrives while one is pending or sending is ignored, and an assertion flags it in simulation. The scheduler spaces launches by at least a period (10 us), which is far more than the longest pulse (at most 81 cycles of lead and 1,024 cycles of samples), so this never happens in a legal configuration.

The number of samples is 4·CHIRP_BINS in chirp mode and ceil((GATE_BINS - u)/4) in gate mode, which is 0 when GATE_BINS ≤ u. A counter of lane slots from lane 0 of the first cycle sets the sample flag of each lane, and the generator returns to idle after the cycle of the last sample, while that sample is still in the lane pipeline. Each lane therefore holds DAC_AMP from its own load, so a launch taken in the next cycle cannot change the last samples of the previous pulse. Its own first sample comes at least 16 cycles later, after those have left.

``gen_cancel_i`` in cycle d + 1 returns the generator to idle and clears the sample flags of every stage of both lanes in the same clock edge. The output register still takes the sample that was in its last stage, so the samples of cycles up to d + 2 leave as computed and ``aom_dac_o`` is 0 from cycle d + 3 on. A cancel that arrives after the pulse has been sent only clears an empty pipeline.

The ring entry is read in cycle g through ``gen_launch_i.ring_idx``, and SER_LATENCY and DAC_LATENCY are read in the same cycle. The control keeps both static while the scheduler is armed.

Reset
-----

The state, the countdown, the sample counter, the sample flags and the output registers are reset asynchronously, so ``aom_dac_o`` is 0 during and after reset. The accumulators, the delay lines and the multiplier stages are not reset, because a sample flag is set only after the accumulators of its lane have been loaded.

Fixed-point formats
-------------------

==========================  =======  ======================================================================
Quantity                    Bits     Growth and rounding
==========================  =======  ======================================================================
Chirp phase and step        48       Exact modulo 2^48 cycles, two halves of 24 bits
Start value products        39       32 by 7 signed, exact
Phase sum                   22       Upper bits of the chirp and carrier phases, each truncated
Table value                 17       round(2^16·cos), unsigned
Table slope                 12       round(2^9·2π·sin), unsigned
Slope product               25       13 by 12 signed, exact
Cosine level                20       2^-18 of full scale, slope product truncated by 13 bits
Amplitude                   14       ±DAC_AMP
Amplitude product           34       20 by 14 signed, exact
Sample                      14       Round half up by 18 bits, within ±8,191
==========================  =======  ======================================================================

Assertions
----------

==============  ================================================================================
Module          Property
==============  ================================================================================
jd_chirp_gen    No launch arrives while another is pending or sending
jd_chirp_gen    The first sample lies on a lane and at least 12 cycles after the launch
jd_chirp_gen    ``aom_dac_o`` is 0 two cycles after a cancel
jd_chirp_gen    The generator is idle after the cycle of the last sample
jd_chirp_lane   Every sample lies within ±8,191 before it is cut to 14 bits
jd_chirp_lane   A lane is never loaded in a cycle that carries one of its samples
==============  ================================================================================

The unit has no testbench of its own. The top-level DAC tests compare every sample with the reference model, in gate mode (``make run-top_dac_gate``), in chirp mode at both ends of DAC_LATENCY and SER_LATENCY (``make run-top_dac_chirp_lat_d0_s0`` and its three siblings) and across a cancel (``make run-top_chirp_disarm_cancel``).

Area and timing
---------------

The generator was synthesized alone with ``JD_DESIGN=jd_chirp_gen make synth`` (ASAP7, hierarchy kept). It met timing at both corners, with a worst register-to-register setup slack of 1,180 ps at the slow corner.

===============================  =======  ===========
Part                             Cells    Area (µm²)
===============================  =======  ===========
jd_chirp_gen in all               22,530      3,078.3
Six start-value multipliers        8,662      1,199.2
One lane (of two)                  5,633        772.3
===============================  =======  ===========

The start-value multipliers are used once per launch and take two fifths of the area. Sharing one multiplier over six cycles would need about five more cycles before the earliest first sample, which comes 16 cycles after the launch, so it is not done.

Limitations
-----------

The truncation of both phases to 2^-22 cycles adds on average one LSB of the phase sum (1.5 µrad), the same for every sample. A launch that overlaps a pending one gets no waveform, which the scheduler's spacing rules out.

Gauge filter
============

The gauge filter is a fourteen-stage pipeline that takes one demodulated bin at most every two cycles. It pairs bin b with bin b-L of the same pulse through a 256-entry delay line, updates the bin's high-pass state, writes the new record back to the streamer and then forms the averaged 16-bit result. Every bin carries its own copy of the pulse settings down the pipeline, so two pulses can follow each other with a single free bin slot between them. The arithmetic that you see at the ports is specified in the interface specification (gauge filter and trace packer section). This page explains how it is built.

Pipeline
--------

Stage n holds the bin n cycles after it arrived on ``dm_i``.

=====  ================================================================  =============================
Stage  Work                                                              Carry chain
=====  ================================================================  =============================
1      Register the bin, select the settings, issue the delay-line read  8-bit address subtract
2      Write bin b into the delay line, read data arrives                17-bit compare (b < L)
3      Register the partner read                                         none
4      x = φ(b) - φ(b-L), Δ = δ(b) - δ(b-L), pair check, y0              32-bit subtract
5      u = y0 + Δ·2^8                                                    31-bit add
6      u >>> k and rounding bit u[k-1]                                   none (barrel shift)
7      v = u - (u >>> k) - u[k-1]                                        31-bit add with carry-in
8      Saturate y, strain rate v - y0, new record to ``rec_wr_o``        32-bit subtract
9      Select w by OUT_MODE, zero it when the pair is bad                none
10     Difference w(b) - w(b-N), window validity                         33-bit subtract
11     Running sum S                                                     36-bit add
12     S >>> h and rounding bit S[h-1]                                   none (barrel shift)
13     Add the rounding bit                                              36-bit increment
14     Saturate, invalid code, flags, pulse counts                       36-bit compare, 18-bit counts
=====  ================================================================  =============================

The new record leaves 8 cycles after the demodulator's bin and the result 14 cycles after it. The pulse counts follow one cycle after the result of the last bin.

Delay line
----------

The delay line is one fakeram_256x64 macro behind the RAM wrapper, addressed by the low eight bits of the bin number. A bin reads its partner at address (b - L) mod 256 in stage 1 and writes its own entry at b mod 256 in stage 2. The next bin cannot reach stage 1 before the cycle after that write, so the one port never sees two requests in one cycle and a gauge of 256 still reads the old entry before it is overwritten.

==========  ======  =========================================
Bits        Width   Field
==========  ======  =========================================
63:50       14      Unused, written as 0
49:18       32      Unwrapped phase φ
17:2        16      Step δ
1           1       Record status was HIT
0           1       Faded
==========  ======  =========================================

The macro is never initialized. The entries read for b < L belong to an older pulse or hold power-up contents, and the pair check discards them through the b < L rule.

Fixed-point formats
-------------------

All values are two's complement. One phase LSB is 2π/2^16 rad (95.9 µrad), and one y LSB is 2^-8 of that.

================  ======  ============  =============================================================
Signal            Bits    LSB           Growth and rounding
================  ======  ============  =============================================================
δ                 16      phase LSB     From the demodulator
φ                 32      phase LSB     Modulo 2^32
x                 32      phase LSB     Difference modulo 2^32, read as signed
Δ                 17      phase LSB     One bit of growth, exact
y0, y             30      y LSB         Range ±2^29 y LSB, about ±201 rad
u                 31      y LSB         y0 + Δ·2^8 needs at most 31 bits, exact
v                 31      y LSB         u minus the leak, never larger in magnitude than u
strain rate       32      y LSB         v - y0, exact
w                 32      per mode      Zero when the pair is bad
S                 36      per mode      Sum of up to 16 values of 32 bits, exact
sample            16      per mode      S / 2^h, rounded half up once, clipped to ±32767
================  ======  ============  =============================================================

Every width is large enough for the exact result, so the only rounding steps are the leak and the final shift.

High-pass rounding
------------------

The leak floor((u + 2^(k-1)) / 2^k) is computed without an adder as (u >>> k) + u[k-1], because adding 2^(k-1) before the shift carries into bit k exactly when bit k-1 of u is set. Stage 7 then forms v = u + ~(u >>> k) + !u[k-1], which is one 31-bit adder with the rounding bit in its carry-in. In bypass the shifted value and the rounding bit are forced to 0, so v = u.

The leak is zero whenever -2^(k-1) ≤ u < 2^(k-1). A quiet bin therefore stops decaying inside a dead band of 2^(k-1) y LSB, which is 2^(k-9) phase LSB. At k = 10 that is 2 phase LSB (0.19 mrad), and at k = 16 it is 128 phase LSB (12.3 mrad). Truncating the leak instead would leave a one-sided band twice as wide, and without the 8 fraction bits the band would be 256 times wider. That is the stuck state of a 24-bit state at k = 10 that the design review describes. Saturation of y keeps a long run of large steps from wrapping the state.

Moving average
--------------

The average is a running sum. Stage 10 keeps the last 16 values of w in a shift register and forms w(b) - w(b-N), and stage 11 adds that difference to S. The first bin of a pulse clears the shift register and restarts S, so no value of the previous pulse enters a window. The sum is exact modulo 2^36 and the true sum always fits, so the running sum never drifts. A counter of consecutive bins with a good pair, which saturates at 16, decides whether the window ending at b is valid, and it also covers the bins b < N-1 at the start of the pulse.

Because the shift by AVG_LOG2 and the shift by OUT_SHIFT are applied as one shift by h, the mean is never truncated before the output rounding.

Assertions
----------

==========================  ==========================================================================
Assertion                   Checks
==========================  ==========================================================================
a_bin_slot                  No bin arrives in two consecutive cycles
a_in_pulse                  Every bin other than a first bin belongs to a pulse that has started
a_sop_bin_zero              The first bin of a pulse is bin 0
a_bins_ascend               Bins of a pulse arrive in ascending order without a gap
a_gauge_range               The gauge of a pulse is 1 to 256
a_hp_k_range                HP_K is 0 or 4 to 16
a_out_mode_range            OUT_MODE is not 3
a_avg_range                 AVG_LOG2 is at most 4
a_line_port                 The delay line is never read and written in one cycle
a_flags_exclusive           stream_invalid and edge_invalid are never both set
a_invalid_code              The value is the invalid code exactly when one of the two flags is set
a_write_latency             Every bin leaves ``rec_wr_o`` 8 cycles after it arrived
a_output_latency            Every bin leaves ``gf_o`` 14 cycles after it arrived
==========================  ==========================================================================

The unit has no testbench of its own. It is verified at the top level against the reference model.

Sample path
===========

The sample path turns the two converter words of each cycle into one complex sample per polarization and bin. The capture trims the 14-bit codes, flags overrange, checks the converter test patterns and opens the acquisition window after each launch. The downconverter mixes the trimmed samples to baseband with a numerically controlled oscillator (NCO), decimates them by four in two half-band filters and applies a 32-tap matched filter at the bin rate. Every operation is fixed-point and is given here bit-exactly, so you can build a bit-accurate model from this section alone.

In this section, port cycle c is the cycle in which a word is present on ``adc_x_i`` and ``adc_y_i``, and x(c, i) is the code on lane i of that word (lane 0 earlier). Sample index 2c + i counts converter samples, and position 8c + 4i is the sample's position on the serializer timeline. Cycle R is the first cycle after reset, as defined at the start of the interface specification.

Trim
----

Each code is a 14-bit two's complement number. The trimmed sample of channel X is

::

   s = sat16(((((x << 2) + x_offset) · x_gain) + 2^13) >> 14)

and channel Y uses ``y_offset`` and ``y_gain``. The offset is signed and counted in trimmed LSBs (a quarter of a converter LSB). The gain is a 16-bit unsigned number in which 0x4000 is 1.0. The shift is arithmetic, so the rounding is half up. sat16 clamps to -32768 .. 32767. After reset the offsets are 0 and the gains 0x4000, which gives s = 4x exactly. When the capture registers change in cycle w, the new offset applies from port cycle w - 1 and the new gain from port cycle w - 2, so the samples of port cycle w - 2 combine the old offset with the new gain.

A sample is overranged when its code is -8192 or 8191, or when sat16 clamped it. The overrange bit of a cycle is set when any of the four samples of that cycle (two lanes, two channels) is overranged. A bin is overranged when any cycle of its slot is.

Test patterns
-------------

When ``tp_enable`` is set, one checker per channel compares the codes with the converter's test pattern. ``tp_prbs`` selects the pattern, and the samples still flow down the sample path unchanged.

==========  =======================================================================================
Pattern     Next code from the previous ones
==========  =======================================================================================
Ramp        p(k) = p(k-1) + 1, modulo 2^14
PRBS        Bit stream b(n) = b(n-14) XOR b(n-15) (PRBS-15, x^15 + x^14 + 1, not inverted). Code k holds bits b(14k) .. b(14k+13), with b(14k) in bit 13. So bit 13 of p(k) is p(k-1)[13] XOR p(k-2)[0], and bit j < 13 is p(k-1)[j] XOR p(k-1)[j+1].
==========  =======================================================================================

The code index k runs over lane 0 and then lane 1 of each cycle. The generator may start from any state except all zeros.

A checker is unlocked after reset and while ``tp_enable`` is clear, and a change of ``tp_prbs`` unlocks it. While unlocked it predicts each code from the two codes received before it. It locks after 8 consecutive cycles in which both codes of the channel match their prediction. While locked it predicts each code from its own expected sequence, which it seeds with the received codes at lock, and every code that differs from its expected value adds 1 to the channel's error count. The checker unlocks after 4 consecutive cycles in which both codes of the channel differ from their expected values. Errors are counted only while locked.

==================  =====================================================================================
Output              Meaning
==================  =====================================================================================
``tp_lock_x``       X checker locked
``tp_lock_y``       Y checker locked
``tp_err_x``        X error count, 32-bit, saturates at 2^32 - 1, cleared while ``tp_clear`` is set
``tp_err_y``        Y error count, as X
``tp_err`` event    Asserted for one cycle for every cycle in which at least one error is counted
==================  =====================================================================================

Counts are not cleared by ``tp_enable``. The counts follow the codes by 3 cycles and the event by 4.

Acquisition window
------------------

The window is built from bin slots of two cycles. Slot parity is fixed by reset: a slot starts at every port cycle c for which c - R is even.

A launch event with serializer bin ``ser_bin`` in cycle c_L has its launch edge at position E = 8·c_L + ser_bin. The window of the pulse starts at position p = E + 4·``win_offset``, where ``win_offset`` and ``win_length`` are taken from the launch's ring entry when the launch arrives. The window opens at the slot that contains p. Call c_0 the first port cycle of that slot. The alignment phase is a = p - 8·c_0, from 0 to 15. Bin b of the pulse is the slot that starts at port cycle c_0 + 2b, for b from 0 to ``win_length`` - 1, and its output is the matched-filter output centred on position p + 16·b.

In chirp mode the window is longer by the compressor's look-ahead, and the refusal rules below count a margin after it, as the chirped launch and pulse compression section gives.

Windows may follow each other without a gap, but they never overlap. The capture refuses a launch in two cases:

* the launch event arrives while the window of an earlier launch has not opened yet, unless that window opens in the same cycle,
* the previous window is still open at the launch's c_0.

A refused launch opens no window, so no bin, record request, record write or trace exists for it, and its pulse index is missing from the trace stream. For every refused launch the capture asserts the ``win_overlap`` event for one cycle, at c_L + 2 in the first case and at c_0 + 4 in the second. The event increments CNT_WIN_OVERLAP and sets IRQ_STATUS.WIN_OVERLAP. A launch whose window length is 0 is ignored without an event, and APPLY never passes such a length.

The refusal is made by the capture after the launch has left, so everything ahead of the capture treats a refused launch as a launch. Its gate is sent on ``launch_ser_o``, it counts in CNT_LAUNCHED, and it uses up its grid index, its ring entry and its acquisition sequence number. It is the previous pulse of the launch after it, both for the record tags and for the reinitialized and high-pass reset rules (see Pulses and configuration). When the first pulse after an ARM is refused, the pulse after it is therefore not reinitialized unless its own configuration differs. A refused launch also makes the first of the NCO loads below, but never the second.

The control rejects a window that does not fit in the period with one bin of margin, so a launch is refused only when the time base addend is well above nominal (about 7 ppm at full window length), when a commanded time step brings a launch close to the previous one, or when software disarms and arms again with a T0 that lies closer to the last launch than the window (an ARM needs T0 only 4,096 ns ahead, which reaches any window longer than about 1,100 bins). The pulse that follows a refused launch expects the refused pulse's records, which were never written, so none of its bins is HIT and all of them are reinitialized, whatever the state area holds. The pulse after it is normal again.

Note that the filters of bin b use the samples of port cycles c_0 + 2b - 53 to c_0 + 2b + 54, so the first and last bins of a window also hold samples from outside it.

The window reaches the rest of the block as sideband bits that travel with the samples. The capture output of port cycle c leaves the capture 5 cycles later, at cycle c + 5, and carries:

==============  ============================================================
Field           Value
==============  ============================================================
``win``         Set on both cycles of every in-window slot
``sop``         Set on both cycles of bin 0
``eop``         Set on both cycles of the last bin
``ring_idx``    The launch's ring index, held from bin 0 to the last bin. Outside a window it is the ring index of the latest launch, from port cycle c_L - 1 on.
``align``       The alignment phase a, held from bin 0 to the last bin
``ovr``         Overrange bit of the cycle's four samples
==============  ============================================================

``cap_desc_o`` is valid for one cycle at c_0 + 5, together with the first cycle of bin 0, and carries the ring index and the alignment phase. The ``ovr_bin`` event is asserted for one cycle at c_0 + 2b + 7 for every overranged in-window bin b. ``idle_o`` is set when no launch is being taken in, no window is pending or open, and no in-window cycle is left in the capture's output pipeline.

NCO and mixer
-------------

The NCO is a 32-bit phase accumulator that free-runs from reset. The phase advances by the increment from each sample to the next, modulo 2^32. The increment of port cycle c is used for the step from lane 0 to lane 1 of cycle c and for the step from lane 1 of cycle c to lane 0 of cycle c + 1. It is set to 0x3000_0000 by reset and is loaded with the ``nco_inc`` of the ring entry that ``ring_idx`` names, at two kinds of port cycle:

* a cycle outside any window whose ``ring_idx`` differs from that of the cycle before, which is c_L - 1 for a launch outside a window and the first cycle after the window for a launch during one,
* the first cycle of a pulse's bin 0 (c_0).

The first load gives the pulse its increment from its launch on, so that the samples ahead of its bin 0, which the filters also use, are mixed with the pulse's own frequency. The second repeats it. It matters only when a pulse has the same ring index as the one before, which happens only for the first launch after reset. Every later launch, including the first one after an ARM, has a ring index other than that of the launch before it.

A refused launch makes the first load as any launch does, because its ring index is on ``ring_idx`` outside windows from c_L - 1 on. Its increment is therefore loaded at c_L - 1, or at the first cycle after a window that is open then. It makes no load at c_0, since it has no bin 0. When the launch is refused because an earlier window has not opened yet, that window loads its own increment again at its c_0, and ``ring_idx`` returns to the refused launch after it, so the first cycle after that window loads the refused launch's increment once more. The increment it loads stays in force until the next launch loads its own, and a change that it makes counts as a change for the unsettled bins of later pulses (see Changing the NCO increment). Like any load that comes within 52 cycles of the first cycle after a window, it reaches that window's last bins (see Loads after a window).

With a constant increment the phase of lane i at port cycle c is

::

   theta(c, i) = (2·(c - R) + 10 + i) · nco_inc  mod 2^32

A load never moves the phase. Lane 0 of the load's cycle continues the old ramp, and the new increment applies from the step to lane 1 on. After a change the phase is therefore the sum of every step since R, starting from theta(R, 0) = 10 · 0x3000_0000 mod 2^32, and it differs from the formula above for the new increment by an offset that stays fixed until the next change. A pulse whose increment differs from the previous pulse is reinitialized, so this offset never enters a phase step, but it does turn the samples stored in the records.

The NCO does not restart at a launch. Every bin therefore sees the phase that a continuous 200 MHz reference coherent with ``clk_i`` would have at its sample, which is what you need when the acousto-optic modulator is driven by such a reference. If the modulator drive restarts at each launch instead, every bin of a pulse gets the same extra phase, to within the image rejection given under Half-band decimators, and the gauge difference removes it. The nominal increment for the 200 MHz IF is 0x3000_0000.

The oscillator uses a quarter-wave sine table of 1,024 entries with amplitude 32767, sampled at half-step offsets:

::

   T[i]   = round(32767 · sin(2π · (i + 0.5) / 4096)),   i = 0 .. 1023
   n      = theta[31:20]
   sin(n) = T[n[9:0]] if n[11:10] = 0,  T[1023 - n[9:0]] if 1,  -T[n[9:0]] if 2,  -T[1023 - n[9:0]] if 3
   cos(n) = sin((n + 1024) mod 4096)

The mixer multiplies each trimmed sample by e^(-jθ). For channel X (Y alike):

::

   mI(c, i) = (s(c, i) ·  cos(n) + 2^13) >> 14
   mQ(c, i) = (s(c, i) · -sin(n) + 2^13) >> 14

The results are 18-bit two's complement and never need saturation (\|m\| ≤ 65534). One mixer LSB is half a trimmed LSB, so a full-scale tone at the IF gives a baseband amplitude of 32767 mixer LSBs after the first half-band.

Half-band decimators
--------------------

Both decimators are symmetric half-band filters with a centre tap of 2^16 and unity gain at DC (the coefficients of each filter sum to 2^17). The I and Q parts of each channel are filtered separately with the same coefficients.

The first decimator runs at the converter rate and keeps one output per cycle, centred on lane 0:

::

   y1(c) = (2^16 · m(c, 0) + Σ_{k=1..4} g_k · (m(c + k - 1, 1) + m(c - k, 1)) + 2^16) >> 17

The second runs at one sample per cycle and keeps one output per slot, centred on the slot's first cycle c_s:

::

   u(c_s) = (2^16 · y1(c_s) + Σ_{k=1..10} h_k · (y1(c_s + 2k - 1) + y1(c_s - 2k + 1)) + 2^16) >> 17

Both results are 18-bit two's complement and need no saturation. The sums of the absolute coefficients bound the results to \|y1\| ≤ 83,918 and \|u\| ≤ 131,062.

====  ========  ========
k     g_k       h_k
====  ========  ========
1     39738     41373
2     -8870     -12891
3     2222      6747
4     -322      -3903
5               2275
6               -1272
7               661
8               -307
9               120
10              -35
====  ========  ========

At the converter rate the first filter has its passband up to 0.1 of the sample rate (106.7 MHz) and its stopband from 0.4 (426.7 MHz). The second has its passband up to 0.19 of its input rate (101.3 MHz) and its stopband from 0.31 (165.3 MHz). The bin-rate signal is therefore band-limited well inside its Nyquist band, which the sub-bin phases of the matched filter rely on. The design document lists the computed ripple and attenuation.

Image rejection
~~~~~~~~~~~~~~~

The mixer turns an echo component at f from the carrier into the wanted term at f and an image at -400 MHz - f, which carries the conjugate of the component. The image lies in the transition band of the first filter (0.375 of its rate), where the filter has -50.5 dB. Decimation moves it to 133.3 MHz, a quarter of the second filter's rate, where every half-band has a gain of exactly one half (-6.0 dB). The second decimation folds it onto the bin-rate Nyquist frequency, where only the matched filter attenuates it further.

==============================================================  ==========
Path (figures from ``python3 dv/scripts/check_image.py``)        Rejection
==============================================================  ==========
Mixer and half-bands, at the carrier                            56.5 dB
Mixer and half-bands, worst within ±101.3 MHz (at -3.1 MHz)     56.2 dB
With the matched filter of a 43-bin Gaussian pulse, worst       87.4 dB
==============================================================  ==========

A carrier phase shift φ turns the wanted term by φ and the image by -φ, so every bin moves from the exact rotation by 2·\|sin φ\| times its image part. For a Rayleigh echo of a Gaussian pulse of 43 serializer bins (10 ns at half maximum) with its own matched filter, the image part of every bin is below -80 dB of the bins' RMS magnitude, from the first bin whose filters start after the echo has risen (-84.9 dB measured over 40 echoes). The image alone then moves the phase steps of bins above the fading threshold by 0.016 mrad RMS and 0.111 mrad peak. The mixer and half-bands alone guarantee 56.2 dB for any echo within ±101.3 MHz of the carrier.

An echo with content beyond about 200 MHz from the carrier breaks the rotation, whatever the filters. The converter samples a real signal, so envelope content at -400 MHz - f cannot be told from the conjugate of content at f and reaches the output as image. A pulse with hard edges has such content in every bin (a bare gate of 43 serializer bins leaves an image part of -11.6 dB of the bin RMS, from ``check_image.py --shape gate``), and so has an echo that starts abruptly, in the bins whose filters span the onset (-18.2 dB for the Gaussian echo above, whose start is cut). Note that a float64 model of this section shares the effect, because it sees the same converter samples.

Matched filter
--------------

The matched filter holds 16 phases of 32 real 16-bit coefficients in each of two sets. The pulse's ring entry selects the set (``mf_set``) and the output shift (``mf_shift``), and the pulse's alignment phase a selects the phase. The filter switches to the new pulse's coefficients and shift at the pulse's bin 0 and never mixes two pulses. For bin b of a pulse whose window opens at c_0, each part of each channel (I and Q of X and Y) is

::

   acc(b) = Σ_{t=0..31} coef[set][a][t] · u(c_0 + 2·(b + 16 - t))
   out(b) = symsat15(rhe(acc(b) / 2^(12 + mf_shift)))

rhe rounds to the nearest integer with ties to even. symsat15 clamps to -16383 .. 16383, so -16384 never appears and a value can always be negated within 15 bits. The accumulator needs 38 bits.

Tap 16 multiplies the sample centred at the start of the bin's slot and lower taps multiply later samples. For bin b to be centred on position p + 16b, write into phase a the template delayed by a sixteenths of a bin:

::

   coef[set][a][t] = round(A · w(16 - t - a/16))

where w(τ) is the real template τ bins from its centre (for a matched filter, the pulse envelope) and A sets the scale. The template can span from -15.94 to +16 bins.

Coefficient memory
~~~~~~~~~~~~~~~~~~

Coefficients are written one at a time through the coefficient write port of the control, which gives the set, phase, tap and 16-bit value. The memory stores four taps per 64-bit word at word address {set, phase, tap[4:2]}, with tap t in bits 16·(t mod 4) + 15 .. 16·(t mod 4).

Writes are staged. A write puts its value into lane tap[1:0] of a 64-bit staging word, and a write to lane 3 stores the whole staging word at the address of that write. You must therefore write all four taps of a word, with tap 4k + 3 last, and writing every phase in ascending tap order does this. A lane you do not write keeps the value staged for the previous word. The memory is not initialized, so write every phase of a set before a pulse uses it.

A pulse reads its 32 coefficients once, in the 12 cycles after its bin 0 leaves the second half-band (from c_0 + 48), and uses them from its bin 0 on. Write the set that the running pulses do not use, and switch ``mf_set`` with APPLY. A write to the set in use takes effect at the first pulse whose read starts after the store. A stored word is never delayed by more than one cycle.

Latency
-------

All delays are fixed and independent of configuration.

================================================  ====================
Event                                             Cycle
================================================  ====================
Capture output of port cycle c (``adc_o``)        c + 5
``cap_desc_o`` of a window opening at c_0          c_0 + 5
``ovr_bin`` event of bin b                        c_0 + 2b + 7
Downconverter output of bin b (``dc_o``)          c_0 + 2b + 91
================================================  ====================

The bin centred on position P = p + 16b therefore leaves the downconverter 91 cycles after the port cycle of its slot start, at cycle (P - a)/8 + 91. ``dc_o.hdr.valid`` is high for one cycle per in-window bin and never on two consecutive cycles. ``hdr.bin`` counts from 0 at ``sop``, ``eop`` marks the last bin, ``hdr.ring_idx`` is the pulse's ring index and ``ovr`` is the bin's overrange bit.

Changing the NCO increment
--------------------------

A pulse gets its increment at c_L - 1 or later, and at the latest at c_0 (see NCO and mixer). Samples from the port cycle of a load onward lie on one phase ramp of the new increment. Call c_N the last port cycle, up to and including c_0, in which a load changed the increment, so that the new increment differs from the one used in the cycle before. Bin b is unsettled when its oldest filter sample precedes that change, that is, when

::

   c_0 + 2b - 53 < c_N

The downconverter outputs zero in both parts of both channels of every unsettled bin. With d = c_0 - c_N, bins 0 to floor((52 - d) / 2) are unsettled when d ≤ 52, and none is when d ≥ 53. So a launch outside a window, whose load comes at c_L - 1, leaves no bin unsettled when its window starts 53 cycles or more after c_L - 1 (a window offset of about 106 samples or more). At most bins 0 to 26 are unsettled, when the change comes at c_0 itself. That happens for a pulse whose window follows the previous window without a gap and for a pulse with the same ring index as the pulse before it (the first launch after reset). A load that returns to an earlier increment is a change too. After reset the increment is 0x3000_0000 and no change has happened.

A pulse with unsettled bins either has a changed increment, so it is reinitialized, or follows a refused launch, so none of its bins is HIT. Its own output is invalid in both cases. Its zero samples are stored in the records, so in the next pulse these bins have z = 0 and the demodulator reports them faded. Their output is the invalid code, their phase holds, they count in the trailer's faded field and in CNT_FADE, and every bin paired with one of them is invalid too. From the pulse after that on they are normal. Every other bin keeps its samples.

Loads after a window
~~~~~~~~~~~~~~~~~~~~

The filters of a window's last bins use samples of up to 54 cycles after their slot start, so a load that changes the increment after the window can reach them. Such a load comes from the next launch, accepted or refused, at c_L - 1 or at the first cycle after the window, or from the next pulse's c_0 when its window follows without a gap. No load falls inside a window except at its own c_0, because ``ring_idx`` is held over the window.

For a change in port cycle c_N > c_0, bin b of the window uses a sample mixed with the new increment exactly when c_0 + 2b + 54 ≥ c_N, that is, for every bin

::

   b ≥ ceil((c_N - c_0 - 54) / 2)

up to the last bin. Lane 0 of c_N is still on the old ramp and lane 1 of c_N is the first sample on the new one, so the newest sample of bin (c_N - c_0 - 54) / 2, when that is an integer, already carries the change. These bins are neither zeroed nor flagged. Each of their samples is mixed with the phase of its own lane and cycle, as given under NCO and mixer, so a bin can combine samples of both increments. With W the window length and g = c_N - (c_0 + 2W) the number of cycles from the first cycle after the window to the change, the last floor((54 - g) / 2) bins are reached when g ≤ 52 (27 bins at g = 0) and none when g ≥ 53. The records of these bins hold the same samples as their output.

Reset
-----

Reset clears the NCO, the window state, the test-pattern checkers and counts, the staging word and the pending window. It does not clear the coefficient memory. A launch that arrives before the capture has left reset is lost, and the scheduler never sends one then.

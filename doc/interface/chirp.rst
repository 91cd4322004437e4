Chirped launch and pulse compression
====================================

The block has two launch modes. In gate mode it sends the gated pulse of release 1.0 and processes its echoes exactly as the other sections describe. In chirp mode it sends a linear-FM chirp of 16 to 512 bins (60 ns to 1.92 us) to the acousto-optic modulator's RF DAC and compresses every channel on receive with the chirp's reference, so a bin keeps the range resolution of a short pulse while its energy grows with the chirp's length. Bin b is still the echo that starts offset + 4b ADC samples after its own launch edge.

The register fields named here are listed in the registers section under `Chirped launch and pulse compression <registers.html#chirped-launch-and-pulse-compression>`_.

Launch mode
-----------

LAUNCH_MODE selects the mode for every pulse. It is static: a write is refused with PSLVERR unless CTRL.ENABLE is 0 and STATUS.IDLE is 1, because the two modes have different sample-path latencies. In gate mode the compressor is bypassed with no added latency and every rule of release 1.0 holds unchanged, including every cycle at the ports, every trace and every register, apart from the VERSION register and the new registers. The only addition in gate mode is the carrier on ``aom_dac_o``.

Outside chirp mode the compressor holds still: none of its registers, counters or memory ports changes. H writes are the exception, because you load H before you select chirp mode, so a write is taken in either mode.

Transmitted waveform
--------------------

``aom_dac_o`` carries two signed 14-bit DAC samples per cycle, lane 0 earlier, at 1.0667 GSa/s. Lane i of the word in cycle c is at position 8c + 4i on the port timeline, as the ADC samples are. The external DAC adds DAC_LATENCY samples (0 to 63), so the sample reaches the modulator at position 8c + 4i + 4·DAC_LATENCY.

Take a launch whose gate word leaves on ``launch_ser_o`` in cycle c_L with its edge in bin j, so that the edge is at position E = 8·c_L + j and reaches the serializer's pin at E + SER_LATENCY. The waveform's origin on the port timeline is

::

   Q = E + SER_LATENCY - 4·DAC_LATENCY

so the waveform reaches the modulator at the same position as the gate's edge reaches its pin, within one serializer bin of the grid time. The pulse covers the samples whose position s lies in Q ≤ s < Q + Lp, where Lp is 16·CHIRP_BINS positions in chirp mode and GATE_BINS positions in gate mode, both from the launch's ring entry. For such a sample let τ = (s - Q)/4, its time after the origin in DAC samples (a multiple of 1/4). Its value is

::

   chirp mode:  v = round(DAC_AMP · cos(2π · (θ(c - 20, i)/2^32 + CHIRP_F0·τ/2^32 + CHIRP_RATE·τ²/2^41)))
   gate mode:   v = round(DAC_AMP · cos(2π · θ(c - 20, i)/2^32))

where θ(c, i) is the NCO phase of lane i of port cycle c as the sample path section defines it, loads included. The constant lag of 20 cycles (ChirpNcoLag) ties the transmitted carrier to the receive NCO, so the per-bin phase of consecutive pulses holds no carrier term whatever the period. CHIRP_F0 is the start offset from the carrier in 2^-32 cycles per sample and CHIRP_RATE the sweep rate in 2^-40 cycles per sample squared, both signed, so the instantaneous offset is (CHIRP_F0 + CHIRP_RATE·τ/256)·2^-32 cycles per sample. DAC_AMP is 0 to 8,191. Every sample is within 2 LSB of v computed in float64, and ``aom_dac_o`` is 0 outside a pulse and while the block is in reset. DAC_AMP, CHIRP_F0, CHIRP_RATE, CHIRP_BINS and GATE_BINS come from the launch's ring entry, and SER_LATENCY and DAC_LATENCY from their registers.

Launch lead
-----------

The scheduler decides every launch LaunchLeadCycles = 48 cycles before its gate word leaves, which covers the generator's own latency and the largest DAC_LATENCY. The chirp generator gets the launch then, and the gate and the capture get it 48 cycles later, in the cycles of release 1.0. Every rule of the pulse scheduler section therefore holds unchanged at ``launch_ser_o``, at the launch event and at the launch descriptor, in both modes and with steps, arms and disarms anywhere, with one exception. A step whose ``step_o`` comes 10 to 56 cycles after ``sched_cmd_i.arm`` reaches the countdown up to 47 cycles later than in release 1.0, because its notice arrives before the ARM is checked. If it moves the time forward far enough to make a grid point due or passed in that gap, that grid point is skipped instead of launched, and the ``launch_skipped`` pulses of a run of passed grid points come up to 47 cycles late. Its range check can differ by 1 ns, within the 100 ns margin that the timing section gives. In chirp mode the gate is high for 16·CHIRP_BINS bins from the edge instead of GATE_BINS.

Inside the block this takes the following signals.

==================  =========  ===================================================================================
Signal              Type       Timing
==================  =========  ===================================================================================
``step_notice_o``   step_t     Time base output. The applied step, valid for one cycle 48 cycles before ``step_o``, that is in cycle J - 55
``gen_launch_o``    launch_t   Scheduler output. Valid 48 cycles before ``launch_o`` of the same launch, with its ``ser_bin`` and ``ring_idx``
``gen_cancel_o``    logic      Scheduler output. One-cycle pulse in cycle d + 1 when a DISARM in cycle d cancels a launch whose ``gen_launch_o`` has left and whose ``launch_o`` would have come after d + 1
==================  =========  ===================================================================================

A CMD.DISARM, or a CTRL write that clears ENABLE, in access cycle a reaches the scheduler as ``sched_cmd_i.disarm`` in cycle d = a + 1. The launches whose ``launch_o`` comes in cycle d or d + 1 still leave, as in release 1.0. A launch decided for a later cycle is cancelled: no gate word, no launch event and no descriptor leave for it, its grid index is not used, and ``aom_dac_o`` carries none of its samples from cycle d + 3 on. Samples it sent before that are not taken back.

Receive window
--------------

In chirp mode the capture opens a window of W + C - 1 bins at each accepted launch, where W is WIN_LENGTH and C is COMP_BINS of the launch's ring entry. Bins W to W + C - 2 are look-ahead bins. They are processed by the capture and the downconverter like every other bin, with ``eop`` on the last look-ahead bin and their bin number modulo 2^17 in ``hdr.bin``, and they feed the compressor, which never passes them on. For the refusal rules of the sample path section the previous window counts as open until 512 bins (one hop) after its last look-ahead bin, so a launch whose c_0 falls before c_0 + 2·(W + C - 1 + 512) of the previous accepted window is refused with the ``win_overlap`` event at c_0 + 4, and a launch that arrives while the earlier window has not opened yet is refused as in gate mode. APPLY keeps launches apart by more than this (see Rules), so a refusal needs a fast addend, a time step or a re-ARM close behind the last launch, as in gate mode.

The downconverter marks the bins that it outputs as zero because they are unsettled (see Changing the NCO increment in the sample path section) with ``dc_unsettled_o``, which is valid with ``dc_o``.

Pulse compressor
----------------

Ports
~~~~~

====================  ===  ======================  ================================================================
Port                  Dir  Type                    Function
====================  ===  ======================  ================================================================
clk_i                 in   logic                   Sample clock
rst_ni                in   logic                   Asynchronous reset, active low
launch_regs_i         in   launch_regs_t           LAUNCH_MODE
odd_cycle_i           in   logic                   1 in the odd cycles counted from reset, from the capture
ring_i                in   ring_t                  Configuration ring
dc_i                  in   dc_bin_t                Downconverter output, one bin per slot at most
dc_unsettled_i        in   logic                   The bin on ``dc_i`` is unsettled
h_wr_i                in   h_wr_t                  H coefficient write from the control, valid for one cycle
pc_o                  out  dc_bin_t                Compressed bins towards the phase demodulator
comp_busy_o           out  2 bits                  Bit s is 1 while a pulse that uses set s is in flight
comp_events_o         out  comp_events_t           ``sat_bin`` and ``ovr_bin`` strobes of output bins
idle_o                out  logic                   No pulse data inside the unit
====================  ===  ======================  ================================================================

In gate mode ``pc_o`` equals ``dc_i`` in the same cycle, ``comp_busy_o`` and ``comp_events_o`` are 0 and ``idle_o`` is 1. Every output is driven from a register in chirp mode, except that ``comp_busy_o`` rises combinationally in the cycle of the bin 0 that starts a pulse.

Correlation
~~~~~~~~~~~

In chirp mode the compressor correlates each channel of each pulse with the reference that the pulse's set of H coefficients stands for. Let x(n) be the pulse's input samples of one channel, a complex 15-bit value per bin n from 0 to W + C - 2, and x(n) = 0 for every other n. The pulse is cut into blocks of N = 1,024 bins with a hop of 512 bins, aligned to its bin 0. Block k holds x(512k + m) for m from 0 to 1,023, and its output gives bins 512k to 512k + 511. Blocks are formed for k = 0 up to the block that holds bin W - 1.

The set holds 1,024 complex coefficients of 18-bit signed I and Q parts. The coefficient at address a (0 to 1,023) is H(rev(a)), where rev reverses the 10 bits of a. The reference that the set stands for is

::

   h_H(j) = (1/1024) · Σ_{f=0..1023} conj(H(f)) · e^(+2πi·j·f/1024),   j = 0 .. 1023

and the exact output of bin b = 512k + m, for m from 0 to 511, is the circular correlation

::

   y(b) = Σ_{j=0..1023} x(512k + ((m + j) mod 1024)) · conj(h_H(j))

which equals (1/1024)·IDFT_unscaled(X·H)(m), with X the unscaled DFT of the block. To correlate with a reference h of C taps (h(j) = 0 for j ≥ C), load

::

   H(f) = conj(Σ_{j=0..C-1} h(j) · e^(-2πi·j·f/1024))

with h scaled so that every part of H, rounded to an integer, lies within ±131,071. h_H is then h up to the rounding of H. Because the conjugate in the frequency domain is a circular reversal, outputs 0 to 1,024 - C of each block use no wrapped sample, so bins 0 to 511 are free of wrap-around for every C up to 512. A plain linear reversal of h in time would shift every bin.

The output of each part of each channel is

::

   out(b) = symsat15(rhe(v(b)))

where v(b) is the unit's value of y(b)/2^S before the last rounding, S is COMP_SHIFT, rhe rounds to the nearest integer with ties to even and symsat15 clamps to -16383 .. 16383. For COMP_SHIFT from 16 to 31 and H parts within ±131,071, v(b) differs from y(b)/2^S by at most 1/16 in each part, so an output that is not clamped is within 0.5625 of y(b)/2^S. The word widths that give this bound are in the table below.

Word widths
~~~~~~~~~~~

=====================================  ==========================================================================
Stage                                  Width and rounding
=====================================  ==========================================================================
Input x                                15-bit signed parts, as the downconverter gives them
Forward FFT                            Radix-2² single-path delay feedback, natural order in and bit-reversed order out. Unscaled, so each radix-2 stage grows by one bit and the output fits 26 integer bits. Every twiddle product is rounded half up to 6 fraction bits, so the output is 32-bit with 6 fraction bits.
Twiddles                               24-bit signed, 22 fraction bits, round(2^22·cos) and round(2^22·sin), generated tables
Spectral product                       X·H exact (32 by 18 bits, 49-bit parts), then scaled by 2^-(S + 10) and rounded half up to 12 fraction bits: Z = round(X·H·2^(-S-10+12)), 36-bit parts
Inverse FFT                            Radix-2² single-path delay feedback, bit-reversed order in and natural order out. Unscaled, with every twiddle product rounded half up to 12 fraction bits. 46-bit parts with 12 fraction bits, so v = IFFT(Z)/2^12 needs no saturation before the output stage
Output                                 rhe to an integer and symsat15, as above
=====================================  ==========================================================================

The word widths leave room for every S of 10 or more, because a part of Z can need more than 36 bits only when S is below 10. The bound on v before the last rounding comes from the roundings of the forward FFT (below 2^-7 each), of Z (2^-13) and of the inverse FFT (2^-13), and from the twiddle error of 2^-23 relative to the signal. Because the inverse FFT is unscaled, the rounding errors of Z and of its twiddle products add over up to 1,024 terms of each output, which is why Z and the inverse FFT keep 12 fraction bits. Below COMP_SHIFT 16 the forward FFT's roundings and the twiddle error can take v past the bound for a full-range H, so APPLY and ARM reject COMP_SHIFT below 16 in chirp mode. Assertions check that no word leaves its range.

Timing and flags
~~~~~~~~~~~~~~~~

Every output bin leaves exactly D = 3,328 cycles (CompLatency) after the corresponding input bin arrived on ``dc_i``, so bin b of a pulse whose bin 0 arrives in cycle t_0 leaves in cycle t_0 + 2b + D, for b from 0 to W - 1. D is even, so the bin slot keeps its parity, and it is below the shortest period. ``pc_o.hdr`` carries the pulse's ring index, ``bin`` b, ``sop`` on bin 0 and ``eop`` on bin W - 1. Look-ahead bins and outputs past W - 1 never leave.

The overrange flag of output bin b is the OR of the flags of its input bins b to b + C - 1, and it is also set when any part of the bin is clamped by symsat15. A zeroed bin has no clamped part, so its overrange flag is the OR of its input flags and ``sat_bin`` stays 0 for it. A bin whose input bins b to b + C - 1 include an unsettled bin is output as zero in every part, and its overrange flag follows the same rule. ``comp_events_o.ovr_bin`` pulses in the cycle of every output bin whose overrange flag is set, and ``comp_events_o.sat_bin`` in the cycle of every output bin with a clamped part.

Sets
~~~~

The two sets of H are written through the control, one complex coefficient at a time. A pulse reads the set named by COMP_SET in its ring entry from its first block to its last. ``comp_busy_o[s]`` is 1 from the cycle in which the bin 0 of a pulse that uses set s arrives on ``dc_i`` until the pulse's last H read, so together with the next pulse's set and the most recently launched pulse's set it tells the control which set a write may not touch. The H memory has no reset value.

``idle_o`` is 1 when the unit holds no bin of any pulse in its input blocks, engines, output buffer or event queue. After the last input bin of a pulse it falls back to 1 at the latest in the cycle after the pulse's last output bin.

A reset clears everything in the unit except the H memory, and no bin of a pulse that was in flight leaves after it.

Mode changes
~~~~~~~~~~~~

The compressor starts one or two cycles after ``launch_regs_i.launch_mode`` selects chirp mode, and it takes no bin in those cycles. It stops one or two cycles after gate mode is selected, or once its inverse engines have given the discarded second half of the last block if that comes later, which is at most 1,024 cycles after ``idle_o`` rose. It starts and stops only at the end of an even cycle counted from reset, so every stop lasts an even number of cycles and the unit's bin slots keep the parity of the sample path. Because LAUNCH_MODE changes only while CTRL.ENABLE is 0 and STATUS.IDLE is 1, the unit is empty whenever it stops or starts, and D, the busy rule, ``idle_o`` and the events hold exactly after any number of mode changes. After a reset the unit runs in the first cycle, so a chirp-mode bin in the first cycle after reset is taken.

A mode change leaves the delay lines of the FFT engines as they are. Their contents are don't-care, because no output of an engine is taken from a delay line before a whole block has passed through it after the engine started. The pass-through outputs of gate mode follow ``launch_mode`` in the same cycle.

Rules
-----

APPLY and ARM check the following in chirp mode, in addition to the checks of the registers section.

* Window: WIN_LENGTH follows the length rule of the registers section, and (WIN_OFFSET + 4·(WIN_LENGTH + COMP_BINS + 512) + 4)·15 ≤ 16·PERIOD_NS replaces the gate-mode inequality. The window, its look-ahead and one hop of margin fit in the period. Reported as the window check.
* Field range: CHIRP_BINS and COMP_BINS from 16 to 512, COMP_SHIFT from 16 to 31, and a sweep that starts and ends within ±0x1800_0000 (±100 MHz) of the carrier: abs(CHIRP_F0) ≤ 0x1800_0000 and abs(64·CHIRP_F0 + CHIRP_RATE·CHIRP_BINS) ≤ 64·0x1800_0000. Reported as the field range check.

In chirp mode a pulse is also reinitialized when its CHIRP_F0, CHIRP_RATE, CHIRP_BINS, COMP_BINS or COMP_SET differs from the previous pulse.

An H coefficient write is refused when it would meet a pulse that uses its set, as the registers section gives. STATUS.IDLE also waits for the compressor, so after ENABLE is cleared it rises only when the last pulse has left the compressor and the rest of the sample path.

Trace header
------------

In chirp mode header beat 2 carries the launch mode, the compression set, CHIRP_BINS and COMP_BINS of the pulse. In gate mode these bits stay 0, so a gate-mode trace is the trace of release 1.0.

=========  =====================================================================
Bits       Field
=========  =====================================================================
36         Launch mode, 1 for chirp
37         COMP_SET
47:38      CHIRP_BINS
57:48      COMP_BINS
127:58     0
=========  =====================================================================

WIN_LENGTH in header beat 1 is W, without the look-ahead bins.

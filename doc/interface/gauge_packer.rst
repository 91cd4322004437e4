Gauge filter and trace packer
=============================

The gauge filter turns each demodulated bin into one 16-bit result and writes the bin's new record back to the state streamer. The trace packer frames the results of a pulse into one trace on the AXI4-Stream port. Both units take one bin at most every two cycles and never hold the sample path.

This section gives the arithmetic exactly, so that you can compute every sample of a trace from the phases and steps of the demodulator. All values are two's complement unless they are called unsigned. Shifts written ``>>>`` are arithmetic, and ``floor`` rounds toward minus infinity.

Configuration
-------------

Each unit reads the pulse's ring entry at its own first bin of the pulse and uses it for the whole pulse. The fields below come from the GAUGE and FILTER registers and the ring entry.

==========  ========  ==============================================================
Field       Range     Use
==========  ========  ==============================================================
GAUGE       1-256     Gauge length L in bins
HP_K        0, 4-16   High-pass leak exponent k, 0 bypasses the high-pass
OUT_MODE    0-2       0 phase, 1 strain rate, 2 raw differential phase
AVG_LOG2    0-4       Moving average over N = 2^AVG_LOG2 bins
OUT_SHIFT   0-31      Right shift of the result
TRACE_*     see text  Trace selection: start bin, count and stride
hp_reset    0, 1      The pulse restarts the high-pass state from 0
reinit      0, 1      The pulse is reinitialized (reported in the header only)
==========  ========  ==============================================================

APPLY rejects values outside these ranges, so the units never see them.

Gauge filter
------------

Inputs per bin
~~~~~~~~~~~~~~

For bin b of a pulse the demodulator delivers the record status s(b), the faded flag, the overrange flag, the step δ(b) (16 bits, 2π = 2^16), the new unwrapped phase φ(b) (32 bits, same LSB) and the new record. The record's high-pass field holds the previous pulse's state y_old(b). A bin is good when s(b) is HIT and it is not faded. The faded flag is ignored on a bin that is not HIT.

Differential phase
~~~~~~~~~~~~~~~~~~

The unit keeps φ, δ and the good flag of the last 256 bins of the pulse, so bin b is paired with bin b-L of the same pulse.

::

   x(b) = (φ(b) - φ(b-L)) mod 2^32, read as signed 32-bit
   Δ(b) = δ(b) - δ(b-L), signed 17-bit

The pair is good when b ≥ L and both b and b-L are good. The bins b < L have no partner and are never good.

High-pass
~~~~~~~~~

The high-pass state y is a signed 30-bit value in units of 2^-8 phase LSB (2π = 2^24). With k = HP_K, each good pair updates it as follows.

::

   y0   = 0 if the pulse has hp_reset, otherwise y_old(b)
   u    = y0 + Δ(b)·2^8
   v    = u                                  when k = 0
   v    = u - floor((u + 2^(k-1)) / 2^k)     when 4 ≤ k ≤ 16
   y    = sat30(v)

``sat30`` clips to -2^29 to 2^29 - 1. The leak is rounded to nearest with ties toward plus infinity. Note that a quiet bin therefore keeps a residue y with -2^(k-1) ≤ y < 2^(k-1), which is at most 2^(k-9) phase LSB.

The record written back for bin b carries the following high-pass state. Every other record field is passed through from the demodulator unchanged.

===========================================  ==============================
Case                                         Written high-pass state
===========================================  ==============================
s(b) is not HIT                              0
s(b) is HIT and the pair is not good         y0 (unchanged, or 0 on hp_reset)
Pair good                                    y
===========================================  ==============================

A moving average over invalid neighbours does not change what is written.

Output value
~~~~~~~~~~~~

The unit first forms w(b), a signed 32-bit value selected by OUT_MODE.

==========  ===============  ========================================
OUT_MODE    w(b)             Unit of one LSB of w
==========  ===============  ========================================
0           y                2^-8 phase LSB, 2π/2^24 rad
1           v - y0           2^-8 phase LSB per pulse
2           x(b)             phase LSB, 2π/2^16 rad
==========  ===============  ========================================

The strain rate uses the unsaturated update v, so in bypass it equals Δ(b)·2^8 even when y saturates.

The moving average is a trailing window over the N bins b-N+1 to b of the same pulse. Its result is valid only when every bin of the window has a good pair, so the bins b < N-1 and every window that contains a bin without a good pair give the invalid code. With S the exact sum of w over the window and h = AVG_LOG2 + OUT_SHIFT, the sample is:

::

   r      = floor((S + 2^(h-1)) / 2^h)       (r = S when h = 0)
   sample = min(max(r, -32767), 32767)

The mean is not truncated before the shift, so the whole scaling is rounded once, half up. -32768 (0x8000) is the invalid code and is never a valid sample.

Flags and counts
~~~~~~~~~~~~~~~~

Every bin carries four flags to the packer. The totals of each flag over the bins that a trace carries are the trailer's counts.

===============  ============================================================  =================
Flag             Set when                                                      Trailer field
===============  ============================================================  =================
stream_invalid   s(b) is LATE, SKIPPED, STALE or RERR                          Streamer-invalidated
edge_invalid     the sample is the invalid code and stream_invalid is clear    Other invalid
faded            bin b is HIT and faded                                        Faded
ovr              bin b is overranged                                           Overranged
===============  ============================================================  =================

The first two flags never appear together, and every invalid sample sets exactly one of them. Other invalid therefore covers REINIT bins, bins within L of bin 0 or within N-1 of bin 0, bins whose own fade or partner spoils the pair, and averages that contain such a bin. A faded bin is counted both as faded and as invalid.

Latency
~~~~~~~

============================================  ========
Path                                          Cycles
============================================  ========
Demodulator bin to new record (``rec_wr_o``)  8
Demodulator bin to result (``gf_o``)          14
Last result of a pulse to pulse counts        1
============================================  ========

The new record of bin b therefore reaches the streamer 8 cycles after the demodulator's output for bin b, and the averager never delays it.

Trace packer
------------

Selection
~~~~~~~~~

A trace carries the results of the bins b_i = TRACE_START + i·TRACE_STRIDE for i = 0 to TRACE_COUNT - 1, in that order, and the packer drops every other bin of the window. Sample i of the trace is the gauge filter's result for bin b_i, the same value that the bin would give with the whole window selected.

TRACE_STRIDE counts window bins, not averaged outputs. The moving average does not decimate, so with AVG_LOG2 > 0 the sample of bin b_i is the trailing mean over bins b_i - N + 1 to b_i. To get means over disjoint groups of N bins, set TRACE_STRIDE to N and TRACE_START to N - 1 or more. For example, AVG_LOG2 = 2 with TRACE_START = 3 and TRACE_STRIDE = 4 gives the means of bins 0 to 3, 4 to 7 and so on. A selected bin closer than N - 1 to bin 0 gives the invalid code, as it does without selection.

Selection does not depend on OUT_MODE, GAUGE or HP_K. The gauge filter processes every bin of the window whether it is selected or not, so the high-pass state of every bin is updated and written back as usual.

APPLY accepts only selections with TRACE_COUNT ≥ 1, TRACE_STRIDE ≥ 1 and b_(count-1) < WIN_LENGTH, so the last selected bin always arrives before the window ends. The reset values (start 0, count 131,072, stride 1) select the whole of a full-length window. For a shorter window you must lower TRACE_COUNT before the set can pass.

The trailer counts cover only the selected bins. Each count is the number of samples of this trace whose bin carries the flag (stream_invalid, edge_invalid, faded or ovr), so they add up over the trace exactly as the whole-window counts do over the pulse. With the whole window selected they equal the gauge filter's pulse counts. The event counters in the register map count every bin of the window and do not depend on the selection.

Samples are packed eight to a beat in the order of i, as the trace format section gives. The last sample beat holds the remaining TRACE_COUNT mod 8 samples when TRACE_COUNT is not a multiple of 8. Its unused lanes are 0 and their TKEEP bits are clear.

Framing
~~~~~~~

The trace format, the header and trailer fields and the start and owed-sample rules are given in the trace format section of this specification. The packer fills them as follows.

=====================  ====================================================================
Field                  Source
=====================  ====================================================================
Flags bits 0 to 2      Launch descriptor of the pulse (locked, holdover, reference lost)
Flags bits 3 and 4     Ring entry of the pulse (reinit, hp_reset)
Pulse index, time      Launch descriptor of the pulse
Launch residual        Launch descriptor of the pulse
Alignment phase        Capture descriptor of the pulse
Geometry and filter    Ring entry of the pulse, as programmed
Sample count           TRACE_COUNT of the pulse
Selection              TRACE_START and TRACE_STRIDE of the pulse
Trailer counts         Flags of the selected bins, each count zero-extended to 24 bits
Samples lost           Samples of this trace sent as the invalid code because of host loss
=====================  ====================================================================

The launch and capture descriptors are kept per ring index and are read at the pulse's first bin. A descriptor is replaced only by the launch four pulses later.

FIFO
~~~~

The FIFO holds 256 beats in an SRAM, and four more beats sit in the output registers in front of TVALID. Beats leave in the order they were queued.

Start and skip
~~~~~~~~~~~~~~

A trace is considered at the cycle the window's first bin (bin 0) reaches the packer, whatever TRACE_START holds. It starts when both hold at that cycle:

#. No trace is open. A trace is open from its start until its trailer is queued, and a trailer queued in the same cycle counts as queued.
#. The SRAM has at least three free entries after any beat queued in that cycle.

A trace that starts queues its three header beats in the next three cycles. A trace that cannot start is skipped. None of its beats are sent, ``trace_skipped`` pulses once, and its bins and pulse counts are ignored.

Owed samples
~~~~~~~~~~~~

Samples are packed eight to a beat, and a beat is complete at its eighth sample or at the trace's last selected sample. A complete beat waits in one holding register until it can be queued. It is queued as soon as the SRAM has a free entry and no header beat and no owed beat of the trace is waiting. If it is still waiting when the trace's next beat is complete, its samples are lost and owed, and the new beat takes the holding register. The last beat of a trace is never owed, because no later beat can push it out.

Owed beats are queued in order as soon as the SRAM has a free entry, ahead of the holding register. An owed beat is therefore always a full beat of eight invalid codes. Each owed sample pulses ``host_lost`` once, at most one pulse per cycle, and is counted in the trailer. The trailer is queued after the trace's last sample beat and every owed beat. This can happen before the window ends, because the packer ignores the bins after the last selected one.

Because the loss is decided per beat, you can check a trace under backpressure without a cycle-accurate model. Every sample beat holds either the gauge filter's values or, when it was owed, eight invalid codes. The trailer's lost count is eight times the number of owed beats, so it is at least the number of samples that differ from the gauge filter's values.

Status and events
~~~~~~~~~~~~~~~~~

=================  ===================================================================
Signal             Meaning
=================  ===================================================================
``idle_o``         No trace is open. Beats can still wait in the FIFO.
``trace_skipped``  One cycle per skipped trace
``host_lost``      One cycle per owed sample
=================  ===================================================================

Reset
~~~~~

A reset empties the FIFO and the holding registers and closes any open trace without a trailer, so a frame cut by reset has no TLAST. After reset the packer ignores bins until the first bin of a pulse, and TVALID is low until a header is queued.

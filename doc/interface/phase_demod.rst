Phase demodulator
=================

The phase demodulator turns each bin of the downconverter stream into a phase step. For every bin it requests the bin's record from the state streamer, forms the conjugate product of this pulse's sample and the previous pulse's sample from the record, summed over both polarizations, and converts the sum to a wrapped step and a magnitude. It then adds the step to the record's unwrapped phase and hands the new record, with the step and the magnitude, to the gauge filter. The unit never stalls, and it keeps the spacing of its input stream.

Ports
-----

==================  ===  =================  ==========================================================
Port                Dir  Type               Function
==================  ===  =================  ==========================================================
clk_i               in   logic              Sample clock
rst_ni              in   logic              Asynchronous reset, active low
dc_i                in   dc_bin_t           Bins from the downconverter
ring_i              in   ring_t             Configuration ring, read at the pulse's first bin
rec_req_o           out  rec_req_t          Record request, one per bin
rec_rsp_i           in   rec_rsp_t          Record and status from the state streamer
dm_o                out  demod_bin_t        Step, phase, magnitude and new record, one per bin
demod_events_o      out  demod_events_t     ``fade`` strobe for the fade counter
==================  ===  =================  ==========================================================

All outputs are registered.

Timing
------

Take c as the cycle in which a bin is valid on ``dc_i``. The unit then uses these cycles.

=================================  =================================================================
Cycle                              Event
=================================  =================================================================
c + 1                              ``rec_req_o`` valid with the bin's sop, eop, ring index and bin
c + 1 + RecReadLatency (c + 9)     ``rec_rsp_i`` must be valid with the bin's record and status
c + 36, on the pulse's first bin   FADE_THRESH of ``ring_i[ring_idx]`` is sampled for the pulse
c + 38, on the pulse's first bin   The sequence number of ``ring_i[ring_idx]`` is sampled for the tag
c + 40                             ``dm_o`` and ``demod_events_o`` valid for the bin
=================================  =================================================================

The latency from ``dc_i`` to ``dm_o`` is therefore 40 cycles for every bin, and the output stream has exactly the spacing of the input stream. The ring entry of a pulse must hold from the pulse's first bin until 38 cycles later, which the configuration ring always gives because an entry is rewritten only four launches on.

A response that is not valid at its cycle is handled as LATE. This never happens with a correct streamer, and an assertion reports it in simulation.

Numerics
--------

For a bin with current samples X and Y (15-bit, from ``dc_i``) and previous samples Xp and Yp (from the record), the unit forms

   z = X·conj(Xp) + Y·conj(Yp)

exactly, with real and imaginary parts held as 32-bit integers. Both parts lie within ±2^30.

Step
~~~~

``step`` is a 16-bit two's complement angle with 2π = 2^16, so one LSB is 95.9 µrad. It is the angle of z, wrapped to -π to π. For every z other than 0 it differs from atan2(Im z, Re z) by at most 1.12·10^-4 rad (1.17 LSB), measured on the circle. A z on the real axis is exact: Im z = 0 with Re z < 0, which includes steps of both +π and -π, gives 0x8000, and Im z = 0 with Re z > 0 gives 0.

Magnitude
~~~~~~~~~

``mag`` (16-bit unsigned) and ``mag_exp`` (5-bit two's complement, -16 to 15) give ``|z|`` ≈ mag·2^mag_exp with the CORDIC gain removed. ``mag`` is normalized so that bit 15 is set. The relative error of mag·2^mag_exp against ``|z|`` is at most 6·10^-5. When z = 0, both ``mag`` and ``mag_exp`` are 0.

Fading
~~~~~~

A bin is faded when z = 0 or when mag·2^mag_exp < FADE_THRESH, where FADE_THRESH is the pulse's 32-bit unsigned threshold. The comparison is exact on the reported ``mag`` and ``mag_exp``, so you can check it from ``dm_o`` alone. Note that a FADE_THRESH of 0 still fades a bin with z = 0.

Phase
~~~~~

The new unwrapped phase is the record's phase plus ``step`` sign-extended to 32 bits, modulo 2^32. Both use the same LSB. A faded bin holds its phase.

Results per status
------------------

Only a bin whose record status is HIT is demodulated. Any other status (LATE, SKIPPED, STALE, RERR or REINIT) gives a reinitialized bin.

==============  ============================  ===============  ==========================
Field of dm_o   HIT                           HIT and faded    Other status
==============  ============================  ===============  ==========================
hdr             The bin's header from dc_i    Same             Same
ovr             The bin's ovr from dc_i       Same             Same
status          HIT                           HIT              The status from the record
faded           0                             1                0
step            Step of z                     0                0
phase           Record phase + step           Record phase     0
mag, mag_exp    Magnitude of z                Magnitude of z   0
==============  ============================  ===============  ==========================

``demod_events_o.fade`` is asserted in the cycle of ``dm_o`` for a faded HIT bin only.

The new record in ``dm_o.record`` is built as follows.

==============  =======================================  ======================================
Record field    HIT                                      Other status
==============  =======================================  ======================================
prev_x, prev_y  Current samples X and Y                  Current samples X and Y
phase           New phase (equal to ``dm_o.phase``)      0
hp              The record's hp, passed on               0
tag             Sequence number of the pulse, bits 3:0   Sequence number of the pulse, bits 3:0
reinit          0                                        1
faded           ``dm_o.faded``                           0
==============  =======================================  ======================================

The gauge filter replaces ``hp`` with the new high-pass state before the record is written back.

Reset
-----

While ``rst_ni`` is low, ``rec_req_o``, ``dm_o`` and ``demod_events_o`` are not valid. Bins in flight when the reset is asserted are lost, and no output appears for them after it. A bin on ``dc_i`` in the first cycle after the reset is processed normally.

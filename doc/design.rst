Jackdaw-DAS design
==================

The block is one synchronous design on ``clk_i``. Its sample path runs from the converters through the downconverter, the phase demodulator, the gauge filter and the trace packer, and it never stalls. Everything after the second half-band works on a bin slot of two cycles, so a unit can fold its hardware over the two cycles of a slot and a one-port SRAM can read in one cycle of the slot and write in the other. The state streamer keeps each bin's record in external memory, and the time base, the PPS servo and the pulse scheduler keep launches and timestamps on TAI. The port-level behaviour is in the interface specification.

.. toctree::
   :maxdepth: 1

   design/sample_path
   design/pulse_compress
   design/compress_fft
   design/phase_demod
   design/state_streamer
   design/streamer_model
   design/gauge_filter
   design/trace_packer
   design/timing
   design/chirp_gen
   design/pps_servo
   design/control
   design/physical
   verification
   design_review

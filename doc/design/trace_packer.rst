Trace packer
============

The trace packer turns the gauge filter's results into AXI4-Stream frames without ever holding the sample path. It keeps the launch and capture descriptors of the last four pulses, decides at each pulse's first bin whether the trace can start, keeps the selected bins, packs eight results per beat and queues the beats into a FIFO in front of the stream port. Backpressure from the host is absorbed by the FIFO, and when the FIFO is full the packer replaces whole beats by the invalid code instead of waiting. The frame format and the start, skip and owed-sample rules are specified in the interface specification (trace format, and the gauge filter and trace packer section).

Data path
---------

The launch descriptor is stored at the launch and the alignment phase at window open, each in a four-entry register array indexed by the ring index. At the first bin of a pulse the three header beats are built in one cycle from these arrays and the pulse's ring entry, and are held in three registers until they are written.

In chirp mode the compressor delays every bin by 3,328 cycles, so a pulse's capture descriptor, and with a short window and period even the next pulse's launch descriptor, arrive before the pulse's first bin reaches the packer. The arrays cover this, because consecutive launches use different ring indices and the first bin of a pulse arrives less than two periods after its launch, while a ring index comes back only four launches later, at least four periods after.

Header beat 2 carries the chirp fields (launch mode, COMP_SET, CHIRP_BINS and COMP_BINS of the pulse's ring entry) when LAUNCH_MODE is chirp and zero in gate mode. LAUNCH_MODE is static while pulses are in flight, so the packer reads the register directly at the first bin.

Selection needs no multiplier and no divider. At the first bin the packer loads a gap counter with TRACE_START, a remaining count with TRACE_COUNT and a step register with TRACE_STRIDE - 1. Each bin with a gap of zero and a remaining count above zero is picked, which reloads the gap from the step register and decrements the count. Every other bin decrements the gap. Each bin costs two zero tests and two 18-bit decrements, and bins arrive at most every second cycle.

Picked samples enter a 128-bit packing register lane by lane. When lane 7 is filled, or the trace's last sample is picked, the beat is complete and moves into the holding register, with TKEEP covering the filled lanes. A partial last beat has zero in its unused lanes because the packing register is cleared at lane 0. The four trailer counts are accumulated from the flags of the picked bins, so the gauge filter's pulse totals are used only by an assertion that compares them with the packer's own counts when the whole window is selected.

FIFO
----

A FIFO of 64 beats of 145 bits (128 data, 16 TKEEP, TLAST) would take 9,280 bits, more than the 4,096 bits that may be built from flip-flops. The FIFO is therefore one fakeram7_256x256 macro behind the RAM wrapper, 256 beats deep with 145 of its 256 bits used, followed by an output queue of four registered beats. The head of the output queue is always entry 0, so TDATA, TKEEP, TLAST and TVALID come straight from registers.

The macro has one port. A write takes the port whenever one is due, and a read is issued in any other cycle in which the macro holds a beat and the output queue, counting the read in flight, has a free entry. Read data is written into the output queue, which registers it before use. The sample path writes at most one beat every 16 cycles in steady state, plus four header and trailer beats per trace, so reads get nearly every cycle and the host can take one beat per cycle.

Write arbitration
-----------------

One beat is written per cycle at most, by the first source in this order that has a beat and finds a free entry:

#. the next header beat of a trace that has just started,
#. an owed beat, filled with the invalid code,
#. the beat in the holding register,
#. the trailer, once the trace's last beat has been written and nothing is owed.

The order keeps every trace in sample order, because owed beats are always older than the beat in the holding register. When the holding register is still occupied as the next beat completes, the old beat is dropped and owed, and the new beat takes its place. The last beat of a trace is never owed, because no later beat of the trace can push it out. Owed beats are therefore always full beats of eight samples, and the owed count needs no TKEEP of its own.

Each owed beat adds eight to a strobe counter that pulses ``host_lost`` once per cycle. Beats complete at most once every 16 cycles, so the counter never holds more than eight pending strobes.

Start timing
------------

The trace is complete when its last selected sample is picked, which can be well before the window ends. The last beat is written in the next cycle and the trailer in the cycle after, if the FIFO has room. When the last selected bin is the window's last bin, the next pulse's first bin can arrive two cycles later at the earliest. The start check counts a trailer written in that same cycle as queued, so back-to-back pulses start normally when the host keeps up. The header beats are written in the three cycles that follow the first bin, and nothing else is written in between, so the space checked at the first bin is still free when they are written.

Reset
-----

Every control register, the FIFO pointers and the output queue count are reset asynchronously. A reset therefore discards the FIFO contents and any open trace, TVALID falls, and the host sees the frame end without TLAST. The descriptor arrays and data registers are not reset, because nothing reads them before a new pulse writes them.

Assertions
----------

=========================  ===========================================================================
Assertion                  Checks
=========================  ===========================================================================
a_axis_hold                TVALID stays high until TREADY
a_axis_stable              TDATA, TKEEP and TLAST are stable while TVALID waits
a_closed_before_header     A header is written only after the previous trace's trailer
a_trailer_in_frame         A trailer is written only inside an open frame
a_fifo_write_room          The macro is never written when full
a_fifo_read_data           The macro is never read when empty
a_out_no_overflow          Read data always finds a free output queue entry
a_bin_slot                 No bin arrives in two consecutive cycles
a_pulse_complete           A pulse's last bin arrives before the next pulse's first bin
a_selection_legal          A started trace has a non-zero count and stride
a_selected_bin             Every picked bin is bin TRACE_START + i·TRACE_STRIDE of its window
a_trace_complete           Every selected sample has been picked by the window's last bin
a_whole_window_counts      With the whole window selected, the trailer counts equal the pulse counts
a_descriptors_fresh        Both descriptors of a pulse were written since the ring index was last used
a_strobe_backlog           The host-loss strobe counter stays below 16
=========================  ===========================================================================

The unit has no testbench of its own. It is verified at the top level against the reference model.

Jackdaw-DAS interface specification
===================================

Jackdaw-DAS is a two-polarization coherent interrogator core for distributed acoustic sensing. It takes two 14-bit converters at 1.0667 GSa/s, demodulates optical phase on up to 131,072 range bins per pulse, keeps each bin's state in external memory behind an AXI4 manager port and sends timestamped traces on AXI4-Stream. This document specifies everything you can see at the ports and registers. The microarchitecture is in the design document.

The block is synchronous to ``clk_i`` (533.33 MHz, 1.875 ns). There is one active-low asynchronous reset, ``rst_ni``, which is released inside the block through a two-stage synchronizer. The block leaves reset two rising edges of ``clk_i`` after ``rst_ni`` rises, and no port accepts a transfer before that. Cycle R, the first cycle after reset, is the cycle that begins at the second rising edge of ``clk_i`` at which ``rst_ni`` is high.

.. toctree::
   :maxdepth: 1

   interface/registers
   interface/sample_path
   interface/phase_demod
   interface/state_streamer
   interface/gauge_packer
   interface/timing
   interface/pps_servo
   interface/chirp

Ports
-----

Multi-sample words put the earliest sample or serializer bin at index 0. Every output is driven from a register unless the table says otherwise.

=====================  ===  =====  ===========================================================
Port                   Dir  Width  Function
=====================  ===  =====  ===========================================================
clk_i                  in   1      Sample clock, 533.33 MHz
rst_ni                 in   1      Asynchronous reset, active low
adc_x_i                in   2x14   X polarization, two samples per cycle, two's complement
adc_y_i                in   2x14   Y polarization, two samples per cycle, two's complement
paddr_i                in   12     APB4 address
psel_i                 in   1      APB4 select
penable_i              in   1      APB4 enable
pwrite_i               in   1      APB4 write
pwdata_i               in   32     APB4 write data
pstrb_i                in   4      APB4 write strobes
pprot_i                in   3      APB4 protection, ignored
pready_o               out  1      APB4 ready, low in reset and in cycle R, high from cycle R + 1
prdata_o               out  32     APB4 read data
pslverr_o              out  1      APB4 error
m_axi_aw*              out         AXI4 write address: id 4, addr 40, len 8, size 3, burst 2, lock 1, cache 4, prot 3, qos 4, valid 1; awready in
m_axi_w*               out         AXI4 write data: data 256, strb 32, last 1, valid 1; wready in
m_axi_b*               in          AXI4 write response: id 4, resp 2, valid 1; bready out
m_axi_ar*              out         AXI4 read address, as write address; arready in
m_axi_r*               in          AXI4 read data: id 4, data 256, resp 2, last 1, valid 1; rready out
m_axis_tdata_o         out  128    Trace stream data
m_axis_tkeep_o         out  16     Trace stream byte enables
m_axis_tlast_o         out  1      Last beat of a trace
m_axis_tvalid_o        out  1      Trace stream valid
m_axis_tready_i        in   1      Trace stream ready
pps_ref_des_i          in   8      Reference PPS from the external 8:1 deserializer
pps_out_ser_o          out  8      Output PPS to the external 8:1 serializer
launch_ser_o           out  8      Launch gate to the external 8:1 serializer
aom_dac_o              out  2x14   Samples for the modulator's RF DAC, two per cycle, two's complement
dac_sclk_o             out  1      VCXO DAC serial clock
dac_sync_no            out  1      VCXO DAC frame select, active low
dac_sdin_o             out  1      VCXO DAC serial data
irq_o                  out  1      Interrupt, active high level
=====================  ===  =====  ===========================================================

Every input is sampled at the rising edge of ``clk_i`` and every output changes after it. The input and output delays that synthesis assumes are given in the Constraints section of the synthesis and layout chapter of the design document.

Time positions
--------------

Positions are counted in serializer bins of 234.375 ps. Bin j of the serializer word on the port at cycle c is at position 8c + j. ADC lane i of the word on ``adc_x_i`` and ``adc_y_i`` at cycle c is the sample at position 8c + 4i, so one ADC sample spans four positions. Positions at the pins of the external serializer and deserializer differ from these by their latencies (see the timing section).

Bus protocols
-------------

APB4
~~~~

The slave follows AMBA APB4 with zero wait states. A transfer is its setup phase (``psel_i`` high, ``penable_i`` low) and its access phase one cycle later (``penable_i`` high). A write takes effect at the end of the access phase. Read data and PSLVERR are valid in the access phase. The register map, its access types and its error responses are in the registers section.

AXI4 manager
~~~~~~~~~~~~

The manager reads and writes bin records only. Every burst is a 16-beat INCR burst of 32-byte beats (``len`` 15, ``size`` 5, ``burst`` 1) that covers the 32 records of one burst index, aligned to 512 bytes, so no burst crosses a 4 KB boundary. Reads use ARID 0 and writes AWID 0, so each direction completes in order. ``lock`` is 0, ``cache`` is 4'b0011, ``prot`` is 0 and ``qos`` is 0. Write strobes are all ones. The manager never issues an address outside the programmed state area of the pulse that the burst belongs to, provided that the area lies below 2^40 as the state streamer section requires. Outstanding bounds, ordering, the interlock between writes and later reads, and the handling of SLVERR and DECERR (both are treated as errors) are in the state streamer section.

The AXI partners must be reset together with the block. VALID is held until READY, and the payload is stable while VALID waits.

AXI4-Stream master
~~~~~~~~~~~~~~~~~~

Traces leave on a 128-bit AXI4-Stream. TVALID, once high, stays high until TREADY, and TDATA, TKEEP and TLAST are stable while TVALID waits. Each trace is one frame that ends with TLAST on its trailer beat.

Record and memory layout
------------------------

The record of bin b of a pulse is at STATE_BASE + 16·b, where STATE_BASE is the pulse's 4 KB aligned state area. The record is little-endian: record bit k is bit k of the 128-bit word, and the word of bin b sits in bits 128·(b mod 2) + 127 to 128·(b mod 2) of the 256-bit beat.

=========  ==================================================================
Bits       Field
=========  ==================================================================
127:113    Previous X, I, 15-bit two's complement
112:98     Previous X, Q
97:83      Previous Y, I
82:68      Previous Y, Q
67:36      Unwrapped phase, 32 bits, 2π = 2^16
35:6       High-pass state y, 30-bit two's complement, 8 bits below the phase LSB
5:2        Tag, acquisition sequence number modulo 16 of the pulse that wrote the record
1          Reinitialized: the record was written by a reinitialized bin
0          Faded: the bin was faded when the record was written
=========  ==================================================================

The acquisition sequence number counts launches, refused ones included. An ARM takes no number, so the first pulse after an ARM has the number that follows the last launch before it. A record is accepted (HIT) only if its tag equals that of the previous pulse, its burst's failed-write bit is clear, and the bin 0 request of its pulse follows the bin 0 request of the previous sequence number. A refused launch has no bin 0 request, so no record that arrives for the pulse after it is accepted, whatever its tag, and that pulse has no HIT bin. Before the first bin 0 request after reset, the tag and the failed-write bit alone decide. A record that is not accepted is stale, and its bin is handled as a reinitialized bin and counted. A reinitialized bin outputs the invalid code, and its new record holds the current samples, phase 0, high-pass state 0, the current tag and the reinitialized flag.

Record status
~~~~~~~~~~~~~

Every bin gets one status from the streamer. The status decides the bin's validity and the trailer field that counts it.

==========  ================================================================  ====================
Status      Meaning                                                           Counted as
==========  ================================================================  ====================
HIT         Record arrived in time and accepted                               valid
LATE        Record had not arrived at its bin slot                            streamer-invalidated
SKIPPED     Burst was skipped because its bins had passed                     streamer-invalidated
STALE       Tag mismatch, failed-write bit set, or previous launch refused    streamer-invalidated
RERR        Burst was read with an error response                             streamer-invalidated
REINIT      Pulse is reinitialized, no read issued                            other invalid
==========  ================================================================  ====================

Pulses and configuration
------------------------

Software arms the scheduler with a TAI start time t0. Launch k is placed on the grid t_k = t0 + P_0 + ... + P_(k-1), where P_n is pulse n's period. The interval from launch n to launch n+1 always uses pulse n's period, so a newly applied period first sets the interval that follows the first pulse that uses it. A grid point that would fall fewer than floor(8·P_(k-1)/addend) serializer bins after the previous actual launch, for example after a forward time step, is skipped and counted. The grid index k still advances, and the header's pulse index is k.

The control keeps the configuration of the last four pulses in a ring. At each launch n it writes the entry of pulse n+1: the applied set if an APPLY was captured, or otherwise a copy of pulse n's entry. Every unit reads a pulse's entry through the ring index carried with the pulse's first bin, so it switches configuration at its own first bin of the pulse. No unit reads an entry that was not captured from a checked set.

A pulse is reinitialized when it is the first pulse after arming, or when its window offset, window length, state base, NCO increment or matched-filter set differs from the previous pulse. The streamer then issues no reads for it and every bin has status REINIT. A pulse whose gauge, HP_K or OUT_MODE differs from the previous pulse restarts the high-pass state from 0 (high-pass reset).

Window
~~~~~~

At each launch the launch edge's position E on ``launch_ser_o`` is known to the block. The window starts at position p = E + 4·WIN_OFFSET. It opens at the bin slot of two cycles that contains p, and the alignment phase a = p mod 16 (0 to 15) is reported in the trace header. Bin b of the window is centred on the point of the backscatter at position p + 16·b, so bin b of every pulse is the same point of the fiber whatever the period. The fixed delay from that position to the bin's processing is given in the sample path section.

Trace format
------------

A trace is one AXI4-Stream frame of a three-beat header, the samples and a one-beat trailer. Fields are little-endian: lane k of a beat is bits 16k+15 to 16k, and byte 0 is bits 7 to 0.

Header beat 0:

=========  =====================================================================
Bits       Field
=========  =====================================================================
15:0       Magic, 0xDA5C
23:16      Version, 0x02
31:24      Flags: bit 0 locked, bit 1 holdover, bit 2 reference lost, bit 3 reinitialized pulse, bit 4 high-pass reset, other bits 0
79:32      Pulse index, the grid index k
127:80     TAI seconds of the launch edge at the pin
=========  =====================================================================

Header beat 1:

=========  =====================================================================
Bits       Field
=========  =====================================================================
29:0       TAI nanoseconds of the launch edge at the pin
45:30      Launch residual, the grid time minus the time of the edge's serializer bin, in 2^-16 ns
49:46      Alignment phase
51:50      OUT_MODE
54:52      AVG_LOG2
59:55      HP_K
68:60      Gauge L
90:69      WIN_OFFSET
108:91     WIN_LENGTH
126:109    Sample count of this trace, TRACE_COUNT
127        0
=========  =====================================================================

Header beat 2:

=========  =====================================================================
Bits       Field
=========  =====================================================================
17:0       TRACE_START
35:18      TRACE_STRIDE
57:36      Chirp fields, 0 in gate mode (see the chirped launch and pulse compression section)
127:58     0
=========  =====================================================================

Sample i of the trace is the result of bin TRACE_START + i·TRACE_STRIDE and is in lane i mod 8 of beat 3 + floor(i/8). Each sample is a 16-bit two's complement result, and -32768 (0x8000) is the invalid code. The last sample beat can be partial: TKEEP is set for the bytes of its valid lanes and the other bytes are 0. Header and trailer beats have every TKEEP bit set. How the selection combines with averaging and the output mode is given in the gauge filter and trace packer section.

Trailer beat:

=========  =====================================================================
Bits       Field
=========  =====================================================================
23:0       Streamer-invalidated bins (late, skipped, stale, R error)
47:24      Other invalid bins (reinitialized pulse, gauge edge, bad partner, the bin's own fade, averaged with an invalid bin)
71:48      Faded bins
95:72      Overranged bins
119:96     Samples lost to the host and sent as the invalid code
127:120    0xE5
=========  =====================================================================

The counts cover only the bins that the trace carries. A bin is counted in one of the first two fields at most, by the first reason in the table's order. A faded bin is counted both as other invalid and as faded.

Host backpressure
~~~~~~~~~~~~~~~~~

A FIFO of at least 64 beats sits in front of the stream. A trace starts only if the previous trace's trailer is already in the FIFO and the FIFO has room for its three header beats. Otherwise the whole trace is skipped, nothing of it is sent, and CNT_TRACE_SKIPPED counts it. A sample that finds the FIFO full is not stored. It is owed and is sent later as the invalid code in its place, and CNT_HOST_LOST counts it. The loss is decided per beat of eight samples, as the gauge filter and trace packer section describes. The trailer follows the last owed sample. A started trace therefore always has its stated length and framing, and the sample path is never held.

Reset and drain
---------------

``rst_ni`` resets the whole block, and the AXI partners must be reset with it. While the block is in reset every output holds its reset value (``launch_ser_o``, ``pps_out_ser_o`` and ``aom_dac_o`` are 0, every VALID and READY is low and ``pready_o`` is low). ``pready_o``, RREADY and BREADY rise in cycle R + 1, so an APB access whose access phase falls in cycle R waits one cycle and completes in R + 1. A reset in the middle of a trace ends the stream frame without TLAST, so the host must resynchronize on the header magic.

To reset the block alone, first clear CTRL.ENABLE. The scheduler disarms at once and no new pulse is launched. The window in progress finishes and its trace is sent. From the cycle ENABLE is low the streamer issues no new AR or AW, completes the W data of every AW it has issued and collects every R and B. Bins whose records had not arrived are late, and bursts collected but not yet issued are discarded and marked in the failed-write map. STATUS.IDLE is set, and IRQ IDLE raised, when ENABLE has been low and the capture, compressor, streamer and packer have been idle for 512 consecutive cycles, which is longer than the sample path (see the register map, reset and drain). A reset is safe from then on. The first pulse launched after ENABLE is set again and the scheduler armed is a reinitialized pulse. A pulse launched before ENABLE was cleared can still come before it, when its bins reach the state streamer after ENABLE is set again (in chirp mode, 3,328 cycles after its window opens). Such a pulse is served as a normal pulse: its bursts read before the drain are taken from the prefetch buffer, the rest are read once after ENABLE rises, and every bin whose record arrives in time and is accepted is HIT.

Where requests meet
-------------------

=============================================  ==============================================================================
Case                                           Outcome
=============================================  ==============================================================================
APB write to the shadow set during APPLY       Refused with PSLVERR while APPLY is pending, so the capture never sees a partial set
APPLY written in the cycle of a launch         Captured at the next launch
ARM with an APPLY pending                      ARM captures the shadow set and consumes the APPLY
Commanded time step at a launch                See the timing section: the step takes effect at one stated cycle, and the launch decision of that cycle uses the time before the step
Counter read while it increments               Returns the count before the increment
Counter clear with an increment                Counter reads 1 afterwards
IRQ clear with a new event of the same bit     Bit stays set
Coefficient write and a tap load               Refused with PSLVERR while ENABLE is set or STATUS.IDLE is 0 and the set belongs to the last launched or the next pulse
CMD.STEP right behind another CMD.STEP          The second is refused with PSLVERR
ARM while an ARM is being answered              The second is refused with PSLVERR
ARM and DISARM in one CMD write                Refused with PSLVERR whenever an ARM alone would be, otherwise the DISARM acts and the ARM is dropped without an event, see the registers section
ADDEND or latency write while armed or arming  Refused with PSLVERR, see the registers section
Record write and read of one burst             Reads of a burst for pulse n+1 wait for pulse n's write of that burst, see the state streamer section
H write to a set in use                         Refused with PSLVERR while the set is the next pulse's, the most recently launched pulse's or an in-flight pulse's, see the registers section
LAUNCH_MODE write while busy                    Refused with PSLVERR unless ENABLE is 0 and STATUS.IDLE is 1
DAC_LATENCY write while armed or arming         Refused with PSLVERR, like SER_LATENCY
DISARM with a launch decided ahead              Launches due in the two cycles after the access cycle leave, later ones are cancelled with their DAC samples, see the chirped launch section
=============================================  ==============================================================================

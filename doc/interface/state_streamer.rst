State streamer
==============

The state streamer keeps the 128-bit record of every bin in external memory. It reads each pulse's records ahead of the demodulator through the AXI4 manager port, answers every record request after a fixed latency, and writes the new records from the gauge filter back. The sample path never waits for it. A record that is not available in time is reported with a status other than HIT, and the bin is then reinitialized by the units downstream.

The burst shape, IDs and attributes of the manager port are given in the AXI4 manager section of the interface specification. The record layout and the statuses are given in the record and memory layout section. This section gives the order, the bounds and the timing that you can observe at the ports.

Ports
-----

=================  ===  =================  ============================================================
Port               Dir  Type               Function
=================  ===  =================  ============================================================
clk_i              in   logic              Sample clock
rst_ni             in   logic              Asynchronous reset, active low
enable_i           in   logic              CTRL.ENABLE, low starts a drain
ring_i             in   ring_t             Configuration ring of the last four pulses
rec_req_i          in   rec_req_t          Record request from the demodulator, one per bin
rec_rsp_o          out  rec_rsp_t          Record and status, RecReadLatency (8) cycles after the request
rec_wr_i           in   rec_wr_t           New record from the gauge filter, one per bin
axi_req_o          out  axi_req_t          AXI4 manager outputs
axi_rsp_i          in   axi_rsp_t          AXI4 manager inputs
stream_events_o    out  stream_events_t    One-cycle event strobes towards the counters
idle_o             out  logic              Drain complete
=================  ===  =================  ============================================================

Every output is driven from a register.

Terms
-----

Burst k of a pulse holds the records of bins 32k to 32k + 31 at ``{STATE_BASE, 12'h000} + 512·k``. A pulse of WIN_LENGTH bins has WIN_LENGTH/32 bursts. A pulse is identified by its acquisition sequence number (``ring_entry_t.seq``), which you must increase by exactly one from each launch to the next. The previous pulse of pulse n is pulse n-1, and its expected tag is ``(seq - 1) mod 16``. Pulse n follows its predecessor when the last bin 0 request before its own was that of the pulse whose seq is one less, or when no bin 0 request has been made since reset. A launch that the capture refuses has no bin 0 request, so the pulse after it does not follow its predecessor unless it is the first pulse asked for after reset.

The state area must lie below 2^40, that is STATE_BASE + 16·WIN_LENGTH must not exceed 2^40. The block does not check this. It forms every burst address modulo 2^40, so the bursts of a state area that passes the top are read and written at the bottom of the address space.

A write attempt is made for every burst of every pulse at its first record (the record of bin 32k on ``rec_wr_i``). The attempt is either accepted into the write buffer or dropped. An accepted attempt is later issued on AW, or discarded by a drain. An attempt is resolved when its B response has been accepted, or when it was dropped or discarded.

Record requests
---------------

The demodulator sends one request per bin on ``rec_req_i`` following the bin stream conventions. The streamer reads ``ring_i[ring_idx]`` at the request with ``sop`` set and uses that entry for the whole pulse. The response for a request that is valid in cycle t is valid on ``rec_rsp_o`` in cycle t + 8, every time, whatever the memory does.

The status of a request for bin b of pulse n, in cycle t, is the first of these that applies:

==========  =====================================================================================
Status      Condition
==========  =====================================================================================
REINIT      The ring entry of pulse n has ``reinit`` set at its bin 0 request.
SKIPPED     ARVALID for burst b/32 of pulse n had not been raised by cycle t + 1, and ``enable_i``
            was high in cycle t.
LATE        ARVALID for the burst had not been raised by cycle t + 1 and ``enable_i`` was low in
            cycle t, or the R beat that holds the record had not been accepted (RVALID and RREADY)
            by cycle t.
RERR        The R beat that holds the record had RRESP of SLVERR or DECERR.
STALE       The record's tag differs from the expected tag, the burst's failed-write bit was set in
            the cycle ARVALID for the burst was raised, or pulse n does not follow its predecessor.
HIT         None of the above.
==========  =====================================================================================

``rec_rsp_o.record`` holds the memory data with HIT and STALE and is zero with every other status. EXOKAY is treated as OKAY.

A burst is skipped as soon as the demodulator has asked for any of its bins before its read was issued. Its read is then never issued, so every bin of it is SKIPPED. Because the read latency is at least several tens of bins, the rest of such a burst would arrive too late to be useful.

A record that arrives after its bin was reported LATE is discarded. It never reaches a later request.

Reads
-----

Every read is one burst of one pulse. Reads are issued in ascending burst order within a pulse and pulse after pulse. Within one pulse a burst is read at most once, and a burst that is not read is one whose bins are all SKIPPED (or LATE during a drain). The read of a burst is issued only if all of these hold:

- ``enable_i`` is high.
- Fewer than 32 reads are outstanding. A read counts as outstanding from the cycle its ARVALID is raised until its last R beat is accepted.
- Every write attempt up to and including the previous pulse's attempt for the same burst is resolved (read-after-write interlock).
- The demodulator has not yet asked for any bin of the burst.

Read-ahead crosses pulse boundaries. The reads for pulse n+1 use the window length and state base of ring entry n+1. They can be issued once the demodulator has asked for bin 0 of pulse n and the ring entry after pulse n's entry is valid and holds seq(n) + 1. An entry that still holds an older pulse is never used, so nothing is read for a pulse whose entry has not been written yet. The reads for a pulse whose predecessor's bin 0 was never requested (for example the first pulse after a reset that is not a reinitialized pulse) start at its own bin 0, so its first burst is skipped.

A reinitialized pulse flushes the read-ahead. At its bin 0 request, every read issued for earlier pulses that has not been consumed is abandoned and its data is discarded when it arrives. No read is issued for the reinitialized pulse, and the read-ahead moves on to the pulse after it.

An entry can be rewritten as reinitialized with the same seq after the read-ahead has reached it (an ARM does this to the entry of the next pulse). No read for that pulse is issued from the cycle in which ``ring_i`` shows the rewritten entry, and the reads already issued for it are abandoned at its bin 0 request like those of earlier pulses.

The capture can refuse a launch whose window would overlap the previous one (see the sample path section). The read-ahead can then already have read for the refused pulse, whose bin 0 is never requested. At the bin 0 request of the next pulse such reads are found to belong to another pulse, so they are abandoned as for a reinitialized pulse. The reads for that next pulse start at its own bin 0 request, as for any pulse whose predecessor's bin 0 was never requested. That pulse does not follow its predecessor, so none of its bins is HIT whatever the memory holds. A record that arrives for it without an error response is STALE, and the other bins are SKIPPED, LATE or RERR as the table under Record requests gives. The reads for the pulse after it are issued as usual, so that pulse is served normally.

``rready`` is high from cycle R + 1, the second cycle after reset. It is dropped for one cycle at a time, only when the record read-out needs the prefetch RAM that the beat would be written to. It is never low in two consecutive cycles.

Writes
------

The gauge filter sends one new record per bin on ``rec_wr_i``, at most 64 cycles after the request for the same bin. The streamer pairs records into beats and collects each burst whole in an 8 KB write buffer of 16 bursts. A burst's buffer space is held from its first record until its last W beat is accepted. A first record on ``rec_wr_i`` in the cycle in which another burst's last W beat is accepted finds that burst's space free.

The attempt is dropped when ``enable_i`` is low in the cycle after its first record is on ``rec_wr_i``, or when 16 bursts already hold buffer space. A dropped burst is never written, and none of its records is kept.

A record of bin 32k starts an attempt only when at least 31 records have arrived on ``rec_wr_i`` since the record that started the previous attempt, or when it is the first record after reset. The bin stream conventions always meet this rule, because bursts arrive whole. A record that breaks it is taken as a record of the burst being collected, or discarded when no burst is being collected. As a result, drops reach the failed-write map at least 32 cycles apart whatever arrives on ``rec_wr_i``, and the map's update queue (four entries, which need drops at least 4 cycles apart) never overflows, also when every burst of a pulse is dropped.

An accepted burst is issued on AW after its last record has been collected. AWs are issued in the order of the attempts. The W beats of each burst follow in the same order, 16 beats with WLAST on the sixteenth. WVALID for a burst can rise from the cycle after its AWVALID rises, and it never waits for AWREADY, so a subordinate that takes W data before the address cannot deadlock the port. At most 32 writes are outstanding, counted from the AW handshake to the B handshake. ``bready`` is high from cycle R + 1 and is lowered while the failed-write map has more than two updates waiting, which happens only when B responses, discards and drops come within a few cycles of each other, and lasts a few cycles.

Failed-write map
----------------

The streamer keeps one failed-write bit per burst index (4,096 bits, cleared by reset). The index is k = b/32 within the window, not a field of the address, so the same bit serves every state base.

=======================================================  ===========================================
Event                                                    Effect on the bit of the burst
=======================================================  ===========================================
Attempt dropped                                          Set
Accepted burst discarded by a drain                      Set
B response SLVERR or DECERR                              Set
B response OKAY or EXOKAY, no later attempt dropped      Cleared
B response OKAY or EXOKAY, a later attempt of the same   Left set
burst was dropped or discarded
=======================================================  ===========================================

A later attempt is one made after the write whose B arrives. When a drop and the OKAY of an older write of the same burst happen in the same cycle, the bit is set. The bit is sampled for the STALE rule when the burst's next read is issued, and the interlock guarantees that the previous pulse's attempt is resolved by then. The sample includes every event up to two cycles before ARVALID rises.

The map is held in a RAM and each event is applied by a read-modify-write of a few cycles. A read is issued only when no map update is waiting, so an AR can follow a B response or a drop a few cycles later than it otherwise would. The map bit reaches the read-out before any record of the burst can, so the lookup never makes a bin LATE.

Event strobes
-------------

Each field of ``stream_events_o`` is high for one cycle per event.

========  ======================================================================================
Field     Fires
========  ======================================================================================
late      With a response whose status is LATE, in the cycle of ``rec_rsp_o``
skipped   With a response whose status is SKIPPED
stale     With a response whose status is STALE
rerr_bin  With a response whose status is RERR
rerr      Once per read burst with at least one error beat, the cycle after its last R beat
dropped   Once per dropped attempt and once per burst discarded by a drain
berr      Once per B response of SLVERR or DECERR, the cycle after its handshake
========  ======================================================================================

Drain and idle
--------------

When ``enable_i`` goes low the streamer issues no new AR or AW from that cycle on: a new ARVALID or AWVALID rises only in the cycle after a cycle in which ``enable_i`` was high. An AR or AW whose VALID is already high stays valid until it is accepted. Every R and B is collected and the W data of every issued AW is sent. Requests of the pulse in progress keep their fixed latency, and records that have not arrived, including those of bursts that were never read, are LATE. Bursts that are in the write buffer and have not been issued are discarded, at most one per cycle, only while ``bready`` is high and only once every older write has its B response, and every burst whose attempt starts while ``enable_i`` is low is dropped (see Writes).

``idle_o`` is high when ``enable_i`` is low, no AR or AW is valid or outstanding, no W beat is owed, the write buffer is empty, no failed-write map update is waiting and no response is in flight.

The read-ahead keeps its place through a drain. When ``enable_i`` rises again, reads go on from the first burst that was neither read nor asked for, under the rules of the Reads section, so no burst is read twice. A pulse that was launched before ``enable_i`` fell and whose bin 0 request comes after it rises again is served like any other pulse. The bins of bursts read before the drain are answered from the prefetch buffer, the other bursts are read once after ``enable_i`` rises, and every bin gets its status from the table under Record requests, as for any other pulse. Bins that are asked for while ``enable_i`` is still low are LATE if their burst has not been read.

The read-ahead can also have reached the pulse after the last launched one, whose ring entry keeps the configuration from before the drain and which is never launched. Once ``enable_i`` has been low, the streamer issues a read for a pulse only while ``ring_i`` holds the entry of the pulse after it, which the control writes when the pulse is launched. This hold ends in the cycle after one in which ``enable_i`` is high and ``ring_i`` holds a valid reinitialized entry without its successor, that is, a reinitialized entry of seq s whose following ring entry (index plus one, modulo 4) is not a valid entry of seq s + 1. Such an entry is the entry of the next pulse once an ARM has rewritten it, so the ARM that must follow a drain ends the hold one cycle after its entry shows on ``ring_i``, whether the capture later takes or refuses that pulse. A reinitialized entry that was written before the drain and not launched ends the hold as soon as ``enable_i`` rises. After a drain no read is therefore issued for a pulse whose entry dates from before the drain and which was not launched before it, and the state area in force before the drain is read only for pulses launched before the drain. From the second pulse after the first launch after the ARM on, reads start at the previous pulse's bin 0 request as in the Reads section, even when that first launch was refused.

Reset
-----

In reset ARVALID, AWVALID, WVALID, RREADY and BREADY are low, and ``rec_rsp_o`` and ``stream_events_o`` are zero. Every register has an asynchronous reset, so this holds from the falling edge of ``rst_ni``, or in simulation from the first rising edge of ``clk_i`` if ``rst_ni`` starts low without an edge. Reset clears the failed-write map and empties both buffers. The AXI partners must be reset together with the block.

Where requests meet
-------------------

=================================================  ========================================================
Case                                               Outcome
=================================================  ========================================================
R beat accepted in the cycle of the bin's request  The beat counts as arrived, so the bin is not LATE
ARVALID raised in the cycle after the request      Not SKIPPED, and LATE because its beat cannot be in yet
Drop and OKAY of an older write of one burst       Bit set
B error and a later OKAY of one burst              Bit follows the later response
R beat and read-out on one prefetch RAM            RREADY low in that cycle, no effect on data
Record write and W read on the write buffer        The record write goes first, the W read waits a cycle
=================================================  ========================================================

Throughput
----------

The prefetch buffer holds 32 bursts (1,024 records, 2,048 cycles of look-ahead). With read latency up to 1.5 us (800 cycles) and no interlock wait, the next read is issued as soon as a burst is consumed, so no bin is late. The write buffer holds 16 bursts (about 1.9 us of records), so a complete write stall of 1 us causes no drop. The target is zero streamer-invalidated bins over four consecutive full 131,072-bin pulses, with read latency drawn uniformly from 200 ns to 1.5 us and the write channel stalled on 30% of cycles.

=============================================  ==========  ========================================
Measurement                                    Target      Result
=============================================  ==========  ========================================
Streamer-invalidated bins, pulses 1 to 4       0           0 (``make run-streamer_throughput``)
=============================================  ==========  ========================================

Bounds for exactly-once service
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures above are not a condition that you can check cycle by cycle, so the bounds below state one. When ``enable_i`` stays high, the first pulse after reset is reinitialized, every pulse has the geometry of the one before, and the memory side keeps these bounds, no bin is LATE or SKIPPED and no attempt is dropped. Every record of every pulse that is not reinitialized is then read exactly once and written exactly once.

=====================  =====================================================================================
Bound                  Meaning
=====================  =====================================================================================
Address wait A         ARREADY is low in at most A consecutive cycles in which ARVALID is high, and
                       likewise AWREADY while AWVALID is high
Read latency L         RVALID for beat j of a read is high no later than L + 2j cycles after the later of
                       its AR handshake and the last R beat of the read before it
Write stall S, C       A credit of C cycles starts full. Each cycle with WVALID high and WREADY low uses
                       one, each W handshake gives S back, up to C, and the credit never runs out. With
                       C = S this means runs of at most S cycles of WREADY low.
B latency Lb           BVALID is high no later than Lb cycles after the later of the cycle in which the
                       write's AW and last W beat have both been accepted and the previous B handshake
Period P               Cycles between the bin 0 requests of consecutive pulses
Gauge delay G          Cycles from a request to the new record of the same bin on ``rec_wr_i`` (at most 64)
=====================  =====================================================================================

The bounds follow from the look-ahead and the buffer sizes, with N slots in the prefetch buffer, M bursts in the write buffer and 64 cycles per burst of requests:

- A slot is freed when the last bin of its burst is answered, so the read of a burst N bursts ahead can be issued 64(N - 1) cycles before its first bin, less up to 10 cycles for the issue. This needs A + L + 10 <= 64(N - 1).
- The read of burst k for pulse n+1 waits for the B of burst k of pulse n. Its last record arrives 62 + G cycles after the burst's first request, its W beats end at most 6 + 16(S + 1) + C - S cycles later, its B follows after 1 + Lb cycles, and the read is accepted at most 7 + A cycles after the B. The first beat must arrive by the bin 0 request, so P >= 76 + G + 16(S + 1) + C - S + Lb + A + L.
- A burst holds write buffer space from its first record until its last W beat, at most 70 + 16(S + 1) + C - S cycles, and the next burst starts 64 cycles later. No attempt is dropped while floor((70 + 16(S + 1) + C - S) / 64) < M.

=====================  ===================================  ==========================================
Bound                  Small formal configuration           Product
=====================  ===================================  ==========================================
Prefetch slots         2                                    32
Write buffer           2 bursts                             16 bursts
Writes outstanding     2                                    32
Window                 64 bins (2 bursts)                   up to 131,072 bins
A                      1                                    16
L                      8                                    1,000 (1.875 us)
S, C                   1, 1                                 2, 533 (1 us)
Lb                     2                                    64
G                      4                                    64 at most
P                      136 (at least 123 from the bound)    10 us (5,333 cycles) at least
=====================  ===================================  ==========================================

The inequalities assume a steady flow of one burst per 64 cycles. After a long write stall the B responses of the backlog can come on consecutive cycles, and each one holds the next read back for 3 cycles while the failed-write map is updated. The product values leave room for that, but the inequalities do not state it.

The formal proof in the verification document checks the small configuration, to a bounded depth that covers two pulses. The product values are checked in simulation only, by an assertion module that monitors the bounds and reports whether a run kept them.

State streamer design
=====================

The streamer is split into a read side (``jd_stream_read``), a write side (``jd_stream_write``) and the failed-write map (``jd_stream_fail_map``). The top, ``jd_state_streamer``, only connects them to the AXI4 structs and registers ``idle_o``. The two sides share no state except two narrow paths: the write side tells the read side which write attempt is the oldest one still unresolved, and the read side looks up one map bit per read it issues.

Every queue in the streamer is a ring indexed by pointers one bit wider than its index, so full and empty differ by the wrap bit and every occupancy is one small subtraction. No structure is searched. The only wide compare is the supersede check on the 64-entry attempt queue, which runs on flops once per dropped burst.

Storage
-------

==========================  ==========================  =========================================
Structure                   Implementation              Contents
==========================  ==========================  =========================================
Prefetch buffer             2 x fakeram7_256x256        32 slots of 16 beats, even beats in RAM 0
Prefetch slot table         flops, 32 entries           Tag bits of seq, burst index, map bit,
                                                        16 beat error bits
Write buffer                1 x fakeram7_256x256        16 bursts of 16 beats
Write address table         flops, 16 entries           Address bits 39:9 of the burst
Attempt queue               flops, 64 entries           Valid, superseded, burst index, seq
W FIFO                      flops, 4 beats plus output  256-bit data and WLAST
Failed-write map            1 x fakeram_256x64          One bit per burst index, in words 0 to 63
Map written flags           flops, 64 bits              Word written since reset
Map update queue            flops, 4 entries            Set or clear, burst index
==========================  ==========================  =========================================

Read side
---------

Read pointer
~~~~~~~~~~~~

The read pointer names the next burst to read: the pulse's ring index, seq, burst, burst count, state base and reinit flag. It is loaded in three ways.

- At the bin 0 request of a reinitialized pulse, it is loaded with that pulse, marked as having nothing to read.
- When it has passed the last burst of the pulse that the demodulator is in (or that pulse has nothing to read), it is loaded with the next ring entry at burst 0. This is the read-ahead across the pulse boundary. It waits until the demodulator has reached the pulse, because only then is the next entry due, and until that entry is valid and holds the next seq, so a stale entry is never read.
- At a bin 0 request of a pulse that it does not point to (or to the pulse after), it is loaded with that pulse at burst 1.

Each request of the pointer's pulse moves the pointer past the requested burst if it is not already past it, which is how a burst whose bins have started is skipped. The jump is a single 13-bit increment of the request's burst index, so a pointer that fell behind catches up in one cycle.

The pointer keeps its place while ``enable_i`` is low, and only the issue waits for ``enable_i``. The slots that it has filled for a launched pulse stay valid through a drain, and a pointer that was cleared would reopen that pulse at burst 1 and read its first bursts a second time. Because the pointer moves on during a drain, it can stand on the ring entry of the pulse that the next ARM rewrites as reinitialized with the same seq. The pointer therefore compares that entry with its own seq in every cycle. In the cycle in which the entry reads reinitialized, the issue is held off, and the pointer is marked as having nothing to read, so the entry's bin 0 request flushes the reads already made for it. The entry after the last launched pulse keeps the configuration from before the drain, and no launch will use it, so a register (``drained_q``) set while ``enable_i`` is low holds the issue for any pulse whose successor entry is not in the ring yet. The control writes that entry at the pulse's launch, so the pulse launched before the drain is still read. The hold ends in the cycle after one in which ``enable_i`` is high and a valid reinitialized entry stands in the ring while the entry after it does not hold a valid entry with the next seq. In the order in which the control writes the ring, only the newest entry lacks its successor, and it reads reinitialized once the ARM after the drain has rewritten it, or when the last launch before the drain wrote it that way. Every other entry belongs to a launched pulse, and no read is issued on a reinitialized entry, so the end of the hold never exposes an entry from before the drain that was not launched. The hold ends before the first launch after the ARM, also when the capture refuses that launch and its pulse never has a bin 0 request. The bin 0 request of a reinitialized pulse does not end it, because a pulse launched before the drain can be asked for after ``enable_i`` rises and before the ARM, while the entry after it still holds the configuration from before the drain.

Issue
~~~~~

A read is issued in a cycle without a registered request when the pointer is valid, not on a reinitialized pulse (its own flag or the entry it stands on) and not past its last burst, fewer than 32 slots are in use, the interlock allows it, the AR register is free, and the failed-write map has no update waiting. Skipping the request cycles halves the issue rate to one AR every two cycles, which is 32 times the needed rate, and it keeps the pointer update and the issue decision apart.

The issue writes the AR register (address ``{base + burst[11:3], burst[2:0], 9'b0}``, one 28-bit add), and writes the slot entry at the allocation pointer with the low four bits of the seq and the burst index. It also sends a lookup of the burst's map bit, and the answer is written into the slot entry three cycles later.

The interlock compares the read pointer with the write side's oldest unresolved attempt (see the write side). The read (s, k) may go when the attempt pointer is past (s-1, k): the 16-bit difference of the seqs is positive, or it is zero and the attempt's burst is greater than k. The write side registers its pointer and sends the map update in the cycle that the pointer moves. The update is queued by the next cycle, and a read waits until the queue is empty, so its lookup always sees the map bit of the attempt it waited for.

Slots
~~~~~

Three pointers walk the 32 slots in the same order:

=========  ===============================================================
Pointer    Moves when
=========  ===============================================================
alloc      A read is issued
arr        The last R beat of the slot is accepted (a beat counter follows
           the beats within the slot)
use        The request for the last bin of the slot's burst is answered,
           or a flush sets it to alloc
=========  ===============================================================

A slot is in use from its allocation until both arr and use have passed it, so the number of slots in use is the larger of alloc - arr and alloc - use. The data of a late or flushed slot is still written into the RAM when it arrives, and the slot is reused only after that. This also bounds the outstanding reads by 32 without a separate counter.

A request is matched against the slot at the use pointer only. If that slot belongs to the request's pulse and burst, the record is there once arr has passed the slot, or arr is on the slot and its beat counter is above the record's beat. Otherwise the burst was never read and the bin is SKIPPED (or LATE during a drain).

Prefetch RAMs and RREADY
~~~~~~~~~~~~~~~~~~~~~~~~

Beat j of slot s is at address ``{s, j[3:1]}`` of RAM ``j[0]``. An R beat is registered and written one cycle after it is accepted, and the read-out reads its RAM two cycles after it classifies a request. The classification cycle therefore knows which RAM the read-out will use in the cycle that the next accepted beat would be written, and it registers RREADY low for that one cycle if the beat goes to the same RAM. Consecutive R beats alternate between the RAMs and the read-out uses a RAM at most once per bin slot, so RREADY is never low for two cycles in a row and the R channel keeps at least half its bandwidth, against a need of one beat in four cycles.

Read-out pipeline
~~~~~~~~~~~~~~~~~

The request is valid on ``rec_req_i`` in cycle t.

=====  ===============================================================================
Cycle  Work
=====  ===============================================================================
t      Request on the port
t+1    Request registered. Ring entry at sop, slot match, arrival check, first status
       (REINIT, SKIPPED, LATE or read), orphan flag, RREADY for t+2, use pointer and
       read pointer
t+2    Status and RAM address registered
t+3    RAM read enable and address driven from a register
t+4    RAM output valid, record half and RAM selected
t+4    Map bit of the slot taken from the slot table
t+5    Record registered. Beat error gives RERR, tag, map bit or orphan flag gives
       STALE
t+6    Response registered
t+7    Response registered
t+8    Response on ``rec_rsp_o`` with its event strobe
=====  ===============================================================================

The two spare stages at t+6 and t+7 can absorb a further register if synthesis needs one before the tag compare.

At each bin 0 request the read side keeps the pulse's seq plus one (``cur_next_seq_q``). The next bin 0 request with another seq belongs to a pulse whose predecessor was never asked for, which in the control's order happens only after a refused launch. That pulse's requests carry an orphan flag through the read-out stages, and the status stage in t+5 makes every record that arrives for it STALE whatever its tag, because the refused pulse wrote none of them. Until the first bin 0 request after reset (``cur_valid_q`` low) the flag stays clear, so a streamer reset followed by a pulse that is not reinitialized is decided by the tag and the map bit alone.

Write side
----------

Attempt queue
~~~~~~~~~~~~~

Each accepted burst takes one entry of a 64-entry queue from its first record until it is resolved. Six pointers walk the queue in order:

=========  ============================================================
Pointer    Moves when
=========  ============================================================
col        A burst is accepted at its first record
cc         The last beat of a burst is written into the buffer
aw         An AW is loaded into the AW register, or a burst is discarded
rd         The last beat of a burst is read for W, or a burst is discarded
wd         The last W beat of a burst is accepted, or a burst is discarded
res        A B response is accepted, or a burst is discarded
=========  ============================================================

The buffer slot of an entry is its index modulo 16. Entries from wd to col hold buffer space, at most 16, so two live entries never share a slot. Entries from res to aw are outstanding writes, at most 32, so at most 48 entries are live.

Collection and drop
~~~~~~~~~~~~~~~~~~~

A record is registered on arrival. The first record of a burst is accepted when ``enable_i`` is high and col - wd is below 16. Otherwise the burst is dropped: a registered drop event sets the map bit, fires ``dropped``, and marks every live entry of the same burst index as superseded. An even record waits in a holding register, and the odd record completes the beat, which is written into the buffer in the next cycle. The beat write has priority on the buffer port. Record beats come at most once every four cycles, so W reads get at least three cycles in four.

AW, W and B
~~~~~~~~~~~

An AW is loaded when a complete burst is waiting, fewer than 32 writes are loaded and unresolved, and the AW register is free. W reads start as soon as the burst's AW is loaded. They run ahead into a four-beat FIFO behind the W output register, limited by a count of beats read and not yet accepted (at most five). With the read, the RAM output and the FIFO write, a beat reaches the W register three cycles after its read, and five credits keep the W channel at one beat per cycle.

A B response resolves the entry at res. SLVERR or DECERR sets the map bit and fires ``berr``. OKAY clears the bit unless the entry is superseded. The map gives a set priority over a clear, so a drop and an older OKAY of one burst in the same cycle leave the bit set. BREADY is registered from the map's room signal, so a B is taken only when the map can queue it.

Drain
~~~~~

While ``enable_i`` is low no AW is loaded and every new burst is dropped. A complete burst that is still in the buffer is discarded once everything older has resolved (res, wd and aw equal and no AW valid). The discard moves aw, rd, wd and res together, sets the map bit through the same port as a B error and fires ``dropped``. Like a B, it waits for BREADY, which stands for room in the map queue. Waiting for the older writes means a discard never needs the supersede check, because no older write of the burst can still be outstanding. A discard also waits out a cycle in which a drop is reported, so the two never fall on one ``dropped`` strobe.

Interlock pointer
~~~~~~~~~~~~~~~~~

The write side registers the oldest unresolved attempt each cycle: the (seq, burst) of the entry at res when the queue is not empty, or otherwise the last attempt made (accepted or dropped) with its burst plus one. Dropped attempts are not in the queue. They count as resolved once every older entry is, which is stricter than the rule needs but keeps the comparison to one pointer. The pointer is invalid until the first write attempt after reset, and no read is issued before that.

Failed-write map
----------------

The map keeps bit k of the 4,096 in bit k[5:0] of word k[11:6] of a fakeram_256x64 behind the RAM wrapper. Words 64 to 255 are not used. The macro has one port and no write mask, so every update is a read-modify-write. Updates come at most once per B response, discard or drop, which is a few per burst time (64 cycles), so one sequencer that takes three cycles per update is enough.

Update queue
~~~~~~~~~~~~

The write side can resolve one attempt and report one drop in the same cycle. Both go into a four-entry queue, the resolution first and the drop second, and the sequencer applies them in queue order. A set after a clear of the same bit therefore wins, as the rules require, and an OKAY that is older than a failed write is applied before it. The queue is written directly from the write side's strobes, so an update is in the queue in the cycle after its event.

The write side takes a B, or discards a burst, only while BREADY is high. BREADY is registered from ``count_next <= 2``, where count_next is the occupancy at the start of the next cycle, so a resolution always finds two free entries. A drop cannot wait. The write side therefore starts a burst only when at least 31 records have arrived since the previous burst's first record (``since_first_q``), so drops are at least 32 cycles apart whatever its input, and 64 apart with the product's one record per bin slot. The queue needs them only 4 cycles apart. a_drop_spacing in the write side and in the map check the two spacings.

================  ================================================================================
Bound             Reason
================  ================================================================================
4 entries         With BREADY high, at most 2 entries plus one resolution and one drop in the
                  cycle. With BREADY low, only a drop can enter, at least 32 cycles after the last
================  ================================================================================

a_map_queue_bound checks the bound, and a_resolve_room checks that no resolution arrives without room.

Sequencer
~~~~~~~~~

=========  ==============================================================================
State      Work
=========  ==============================================================================
Idle       With an update waiting and no lookup on the port, read the head's word
Capture    Register the RAM output, or zero if the word was never written since reset
Write      Write the word with the head's bit set or cleared, mark it written, pop the head
=========  ==============================================================================

Reset cannot clear a RAM, so 64 written flags are cleared instead, and a word whose flag is low reads as zero in both the sequencer and the lookup. The map is usable in the first cycle after reset.

Lookup
~~~~~~

The read side issues a read only when the map is idle (queue empty and sequencer idle). With the issue in cycle t, the lookup is registered and reads the RAM in t+1, with priority over the sequencer, which has nothing in flight. In t+2 the RAM output is valid, and the selected bit, gated by the word's written flag, is registered. The answer is valid in t+3 and is written into the slot table at the end of that cycle.

An update that arrives in the issue cycle is applied after the lookup, as with a register map, because the lookup reads the map as it was at the start of the issue cycle.

The earliest request that can hit the slot is registered in t+3 (AR accepted in t+1, the first R beat in t+2). The read-out pipeline therefore takes the map bit from the slot table two stages after the request, in t+5 at the earliest, which leaves one cycle of margin. a_map_in_time checks this. The lookup never makes a bin late. The wait for an idle map can hold an issue back by a few cycles after a B response or a drop, which the 2,048-cycle look-ahead absorbs.

Formal check
~~~~~~~~~~~~

``dv/formal/fail_map.sby`` checks ``jd_stream_fail_map`` alone, at 128 bursts (2 words of 64 bits, kept in flops by the RAM wrapper). The harness drives drops at least 4 cycles apart, resolutions only while its registered BREADY is high, and lookups only while the map is idle. These are the write side's and read side's rules. One watched index, chosen freely and held, is compared with a reference bit that follows the rules of a map in flops, so a set wins over a clear of the same cycle. The harness checks that every lookup is answered exactly 3 cycles later with its own slot and, for the watched index, with the reference bit of the lookup cycle. The map's own assertions (queue bound, room, one resolution per cycle, sequencer on a queued entry, progress within 3 cycles, drop spacing, lookups only while idle, one port user per cycle) are part of every task.

The watched bit is proved by k-induction with three invariants in the harness. The stored bit (the RAM bit, gated by its word's written flag) with the queued updates of the watched index applied in queue order equals the reference bit. In the capture state the RAM output holds the stored bit of a watched head, and in the write state the captured word does. The reach tasks keep the burst indices to bits 0 to 3 of each word, and ``map_bit`` leaves them free.

=====================  =========  ==============  ===================================================
Task                   Depth      Engine          Checks
=====================  =========  ==============  ===================================================
``map_bit``            unbounded  smtbmc yices,   Answer timing, slot and watched bit, the three
                                  k-induction 8   invariants and the map's own assertions
``map_queue``          unbounded  smtbmc yices,   Answer timing and slot and the map's own assertions,
                                  k-induction 8   queue bound included
``reach_set``          20         abc bmc3        Fails as intended: the watched bit is looked up
                                                  while set
``reach_full``         20         abc bmc3        Fails as intended: BREADY drops
=====================  =========  ==============  ===================================================

``make formal`` runs all four, and the design model section gives their times.

In simulation ``a_answer_time`` and ``a_answer_bit`` check every answer against a whole map in flops, which the map keeps for its assertions only. The formal harness leaves that map out (it is not read with ``FORMAL`` defined), because it has no invariant of a few lines.

When the drop was queued ahead of a resolution of the same cycle (a planted fault applied to a copy of the map), ``map_bit`` failed in its base case at step 5, on the invariant of the queued bit. The same copy passed ``streamer_superseded``, ``streamer_superseded_aw``, ``streamer_stress`` and ``streamer_dr3_awready`` with ``a_answer_bit`` in place, so none of these runs makes a drop and a resolution of one burst in the same cycle.

Timing
------

The deepest paths are expected in the issue decision (a 16-bit seq difference and a 13-bit compare, two 6-bit pointer differences and the 16-bit seq compare of the ring entry under the pointer, feeding the AR register enable and the slot writes), the selection of the map bit from the map RAM output (6 levels of 2-to-1 selection into a register), and the supersede check (64 12-bit equality compares from the registered drop index). Each path has one narrow add at most.

The unit alone was synthesized with ``make synth JD_DESIGN=jd_state_streamer`` and timed at the synthesis stage, before placement, with the port budgets of the block's constraints.

==========================  =======================================================
Result                      Value
==========================  =======================================================
Setup, slow corner          +684.5 ps worst slack, from ``ring_i`` into the read
                            pointer (next entry's seq compare), and +1086.3 ps
                            from register to register
Setup, fast corner          +1017.9 ps worst slack
Hold, slow corner           +47.9 ps worst slack
Hold, fast corner           -1.9 ps worst slack on 256 endpoints, the data pins of
                            the write buffer macro
Cells                       37,529
Area                        14,154 um^2, of which 688 um^2 is the map's macro
==========================  =======================================================

The fast-corner hold misses are on flop-to-macro paths, which the layout's hold repair fixes. The streamer's layout meets hold at both corners, as Layouts of the units in the Synthesis and layout chapter gives. The map in flops gave 59,969 cells and 16,827 um^2 in the same flow, so moving it into the macro removed about 22,400 cells.

Assertions
----------

Every property except a_reset_quiet is a clocked assertion of one expression over the design's registers and a few auxiliary registers, so a formal harness can reuse it. a_reset_quiet looks at two cycles of reset, so that it also holds when reset is low from time 0 and the registers take their reset value only at the first clock edge. The submodules define their properties through a local macro, the top states a_read_after_write directly, and all of them are left out when ``SYNTHESIS`` is defined.

======================================  ==================================================================
Property                                Checks
======================================  ==================================================================
a_read_order                            Reads of one pulse in strictly ascending burst order
a_write_order                           Writes of one pulse in strictly ascending burst order
a_read_bound                            At most 32 slots in use, so at most 32 outstanding reads
a_write_bound                           At most 32 writes loaded and unresolved
a_buffer_bound                          At most 16 bursts in the write buffer
a_queue_bound                           At most 64 live attempts
a_use_behind_alloc, a_arr_behind_alloc  Slot pointers stay in range
a_pending_bound, a_fifo_bound           W credits and the W FIFO stay in range
a_read_after_write                      An issued read's previous-pulse attempt was made and is no longer in the attempt queue (checked against the queue, not the pointer)
a_ar_interlock                          An issued read passed the pointer interlock
a_ar_enable, a_aw_enable                No AR or AW loaded while ``enable_i`` is low
a_ar_reinit                             No read for a reinitialized pulse
a_ar_rewritten                          No read for a pulse whose ring entry has been rewritten as reinitialized
a_ar_launched                           After a drain, no read for a pulse whose successor entry is not in the ring
a_hold_start                            The read-ahead hold starts only after a cycle with ``enable_i`` low
a_hold_end                              When the hold ends, the read pointer is invalid or on a reinitialized, rewritten or launched pulse
a_rd_kept                               The read pointer is valid whenever a pulse has been asked for, drains included
a_rd_on_slots                           A pulse whose reads wait in the slots finds the read pointer on it at its bin 0 request
a_ar_stable, a_aw_stable, a_w_stable    VALID held until READY with a stable payload
a_reset_quiet                           No VALID or READY raised while reset is held
a_rsp_latency                           A response exactly RecReadLatency cycles after each request
a_r_issued, a_b_issued                  R and B only for issued bursts
a_r_id, a_b_id                          R and B with ID 0
a_r_last, a_wlast                       RLAST and WLAST on the sixteenth beat only
a_w_after_aw                            W beats only for a loaded AW
a_ram_port                              The two prefetch RAM users never meet on one RAM
a_record_pairs                          A record beat never waits behind another beat write
a_burst_whole                           Every write burst is collected whole before the next begins
a_drop_strobe                           A drop and a discard never share a cycle
a_slots_aligned                         A pulse that is not reinitialized finds no slots of another pulse
a_use_order                             The use pointer never lags the requested burst of its pulse
a_req_eop, a_wr_eop                     End of pulse only on the last bin of a burst
a_req_entry                             The ring entry of a new pulse is valid
a_map_queue_bound                       At most 4 updates in the map queue
a_resolve_room                          A resolution reaches the map only with room granted
a_resolve_one                           A resolution never both sets and clears
a_lookup_idle                           A map lookup only when no update is waiting
a_port_once                             A lookup and a sequencer write never meet on the map RAM
a_answer_time                           Every lookup answered exactly 3 cycles later (simulation only)
a_answer_bit                            Every answer equal to a map in flops in the lookup cycle (simulation only)
a_map_in_time                           A hit takes its slot's map bit only after the lookup has answered
a_map_one_lookup                        One lookup per slot at a time
======================================  ==================================================================

Limitations
-----------

- When the read latency stays above the look-ahead of 2,048 cycles, every bin is late, because reads are still issued for the nearest bursts. A latency burst leaves the state intact and the streamer recovers once the latency falls.
- A dropped write can hold back later reads until every older write has its B response, because the interlock resolves attempts in order.
- The map has one bit per burst index and ignores the state base. A change of state base reinitializes the pulse, so the alias has no effect on the records.
- The seq of each pulse must be one more than that of the pulse before it, across ENABLE cycles too, because the interlock compares seqs.
- The write side relies on the bin stream rules. If a burst's records stopped part way, the next burst's completion would advance the complete pointer past it and its AW would carry stale buffer data. a_burst_whole flags that case, and the design does not recover from it.
- A read waits for an idle map. A long run of B responses on consecutive cycles keeps the map busy and holds reads back for three cycles per response.

PPS servo
=========

The PPS servo disciplines the block's own clock to an external reference PPS. It timestamps each reference edge against the time base, turns the timestamp into a phase error, and steers the VCXO through a 20-bit serial DAC with a fixed-point proportional-integral loop. It makes one time-base step per acquisition to remove the initial phase error, detects lock, rejects edges outside an acceptance window once locked, and holds the averaged DAC word when the reference is lost. The servo runs on ``clk_i``. T(c), A and the bin (A/8) are as in the timing section.

Ports
-----

====================  ===  ================  ================================================================
Port                  Dir  Type              Function
====================  ===  ================  ================================================================
clk_i                 in   logic             Sample clock
rst_ni                in   logic             Asynchronous reset, active low
pps_ref_des_i         in   8 bits            Reference PPS word from the external deserializer
time_i                in   tai_t             T(c) from the time base
ref_phase_ns_i        in   30 bits           T(c) modulo REF_INTERVAL, whole nanoseconds
ref_phase_frac_i      in   32 bits           T(c) modulo REF_INTERVAL, fraction
tb_regs_i             in   tb_regs_t         ADDEND, REF_INTERVAL and DES_LATENCY
servo_regs_i          in   servo_regs_t      Servo registers and the DAC write strobe
servo_step_o          out  step_t            Step command, valid for one cycle
servo_status_o        out  servo_status_t    Flags, timestamp, phase error, averaged DAC word, DAC busy
servo_events_o        out  servo_events_t    One-cycle event strobes
dac_sclk_o            out  logic             DAC serial clock
dac_sync_no           out  logic             DAC frame select, active low
dac_sdin_o            out  logic             DAC serial data
====================  ===  ================  ================================================================

Every output is driven from a register. In this section R is REF_INTERVAL in ns and H = floor(R/2).

Plant
-----

The gains are meant for the following plant, which the recommended settings below assume.

* The VCXO's fractional frequency offset is y = y0 + K·(W - 0x80000), where W is the DAC word, y0 the offset at mid-scale and K = 20·10^-6 / 2^20 per LSB (0.019073 ppb per LSB, ±10 ppm over the 20-bit range). A larger word makes the clock faster. A word takes effect when ``dac_sync_no`` rises at the end of its frame, and the DAC holds 0x80000 until its first frame.
* Time T counts A per cycle, so when the clock runs fast by y, T gains y·R on true time over one interval.
* Bit j of a deserializer word is the level of the reference at its pin at the start of bin j. An edge at true time t is therefore reported in the first bin that starts at or after t, and its timestamp ts lies in [t, t + A/8).
* A serializer bin holds its bit for the whole bin, so the output PPS edge leaves at the start of its bin, which lies in (B - A/8, B] for boundary B (timing section).

With these two quantizers the loop drives the mean of ts - B to 0, which also brings the mean of output PPS minus reference PPS at the pins to 0.

Front end
---------

Edge detection and glitch filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bin j of the word on ``pps_ref_des_i`` in cycle c is a rising edge when it is 1 and the bin before it (bin j - 1, or bin 7 of the word of cycle c - 1) is 0. Only the first rising edge of a word is considered. The edge starts a pulse, which is accepted once the input has been 1 for W = max(GLITCH_MIN, 1) consecutive bins from the edge (the edge bin included). The pulse ends in the first word, from the edge's word on, that holds a 0 after the edge. If it ends before it is accepted, it is a glitch: ``servo_events_o.glitch`` pulses in cycle e + 2, where e is the cycle of the word in which it ended, and nothing is stored.

After a pulse has ended, the front end looks for the next rising edge from the word after the one in which it ended. It also waits for the pulse's timestamp to be stored or dropped, so it starts no earlier than the word of cycle max(c + 8, q + 2) after an accepted pulse and max(c + 8, e + 2) after a glitch (c and q as below). A rising edge in an earlier word, including the rest of the word in which the pulse ended, is not seen.

Timestamp
~~~~~~~~~

The timestamp of an accepted pulse whose edge is in bin j of the word of cycle c is the time of the edge at the deserializer's pin:

.. code-block:: none

   ts = T(c) + (j - DES_LATENCY)·A/8,  rounded down to 2^-32 ns

The block takes T(c) itself, so a step that takes effect in cycle J <= c is in the timestamp and one with J > c is not, whatever the distance between them. ``servo_status_o.ref_ts`` takes the new value, ``servo_status_o.ts_valid`` is set and stays set until reset, and ``servo_events_o.ts_new`` pulses, all in cycle t = max(c + 9, q + 3), where q is the cycle of the word that completes W bins. This cycle t is called the arrival of the timestamp below. Every timestamp arrives, whatever the loop state.

Phase error
-----------

The phase error of a timestamp is its distance from the nearest reference boundary, where the seconds count as multiples of 10^9 ns. With p = ts modulo R (whole ns and fraction):

.. code-block:: none

   e   = p - R   if floor(p) >= H
   e   = p       otherwise
   E16 = floor(e · 2^16)                  (integer, units of 2^-16 ns)
   e32 = E16 saturated to -2^31 .. 2^31 - 1

e is exact to 2^-32 ns and lies from -(R - H) to below H ns. A positive error means the block's time is ahead of the reference. The block takes p from ``ref_phase_*`` in cycle c with the same correction as the timestamp, so p equals ts modulo R exactly. Every comparison below is made on E16, and the loop works on e32.

=================  ==================================================================
Test               Condition
=================  ==================================================================
Under threshold    -LOCK_THRESH·256 < E16 < LOCK_THRESH·256 (LOCK_THRESH in 2^-8 ns)
In window          -ACCEPT_WIN·65536 <= E16 <= ACCEPT_WIN·65536 (ACCEPT_WIN in ns)
Out of range       E16 < -2^31 or E16 > 2^31 - 1, that is, e32 saturated
=================  ==================================================================

LOCK_THRESH 0 never passes. ACCEPT_WIN must be below H - 1,000 ns.

Intervals
---------

The servo divides time into reference intervals that end half an interval after each boundary. An interval end is a cycle E in which ``ref_phase_ns_i`` is at least H and was below H in cycle E - 1. A timestamp whose arrival t satisfies E_(n-1) <= t < E_n belongs to interval n, so a timestamp that arrives in the cycle of an interval end belongs to the next interval. Missing intervals, loss and acquisition pairs are counted in these intervals. A step moves the interval ends along with the phase, and the loop only counts them once its own step is over (see Acquisition).

States
------

The loop is active while LOOP_EN is 1 and DAC_MANUAL is 0. When it is not active the servo is OFF. The states, their flags and the effect of a timestamp that belongs to the interval are as follows. "Used" means that the timestamp drives the loop. PHASE_ERR takes e32 of every used timestamp and of no other.

===========  ======  ========  ========  ====================================================================
State        LOCKED  HOLDOVER  REF_LOST  Timestamp
===========  ======  ========  ========  ====================================================================
OFF          0       0         0         Ignored
ACQ_WAIT     0       h         0         Used as the first edge, go to ACQ_FIRST
ACQ_FIRST    0       h         0         Used as the first edge in place of the earlier one
ACQ_SECOND   0       h         0         Used as the second edge: frequency correction and step, go to STEP
STEP         0       0         0         Ignored
TRACK        0       0         0         First of the interval: used, loop update. Later ones: doubled
LOCKED       1       0         0         First in window of the interval: used, loop update. Later ones in window: doubled. Out of window: outside
HOLDOVER     0       1         1         First of the interval: used as the first edge, ref_return, go to ACQ_FIRST
===========  ======  ========  ========  ====================================================================

In the acquisition states HOLDOVER (h) stays as it was on entry: it is 1 when the acquisition follows a holdover and 0 otherwise. It clears when the frequency correction is made.

Acquisition
~~~~~~~~~~~

When the loop becomes active the servo enters ACQ_WAIT. The integrator I and the average are both set to D·2^16, where D is the word of the last DAC frame started (0x80000 if none since reset), so the loop starts from the word the DAC holds. At each interval end ACQ_FIRST moves to ACQ_SECOND, and ACQ_SECOND moves back to ACQ_WAIT, because the pair must come from consecutive intervals. An interval end in ACQ_WAIT or ACQ_SECOND is counted as a missing interval (see `Missing intervals and holdover`_). In ACQ_FIRST a later timestamp of the same interval replaces the first edge, which keeps the pair one interval apart when the edges arrive close to an interval end.

When the second edge is used, with E16_1 and E16_2 from the first and second edge:

.. code-block:: none

   D = E16_2 - E16_1
   D = D - R·2^16   if D >= R·2^15
   D = D + R·2^16   if D < -R·2^15
   d32 = D saturated to -2^31 .. 2^31 - 1
   I = clamp(I - 256·round(FREQ_GAIN·d32, FREQ_SHIFT))
   W = clamp20(floor(I / 2^16))
   avg = W·2^16

and W is sent to the DAC. In the same decision the servo commands a step of Δ = -e of the second edge, exact to 2^-32 ns. On ``servo_step_o`` the step has sec 0, ns = floor(-e) and frac = (-e - floor(-e))·2^32. Because e never exceeds R/2 in magnitude, the step stays within one second. It takes effect in cycle J = t + 68 or later, where t is the arrival of the second edge, and with J = t + 68 the stepped time is T(J) = B + (t - c + 68)·A - (j - DES_LATENCY)·A/8, just after the boundary B that the edge marks (c and j as in the timestamp). A forward step therefore carries the time across a seconds rollover when the edge lies before a second by more than that distance (for example ts = 41 s + 999,990,000 ns at R = 1 ms gives Δ = +10,000 ns, and the time moves from second 41 into second 42). A backward step never crosses a rollover, because the boundary it returns to has already been passed (ts = 42 s + 10,000 ns gives Δ = -10,000 ns, and the time stays in second 42).

The servo then waits in STEP. It leaves STEP for TRACK at the first interval end E >= s + 192, where s is the cycle in which ``servo_step_o.valid`` is 1, and that interval end starts the first counted interval. Timestamps that arrive before it are ignored. The step takes effect in cycle s + 64, or later when the time base holds it behind a software step (timing section), and the wait of 192 cycles covers one such software step.

Writes while the loop is enabled
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A change of the time or of the rates behind it would reach the servo as a jump of the phase error. The control unit therefore refuses with PSLVERR, while SERVO_CTRL.LOOP_EN is 1, a write to REF_INTERVAL, SER_LATENCY, DES_LATENCY, ADDEND_NS or ADDEND_FRAC and a CMD.STEP whose STEP_NS or STEP_FRAC is not 0 (registers section). The rule reads the LOOP_EN bit itself, so it holds with DAC_MANUAL set as well. Turn the loop off before you change any of them.

A CMD.STEP with STEP_NS and STEP_FRAC both 0 moves the seconds count only and is taken while the loop runs. Because R divides 10^9, such a step leaves T modulo R, and with it ``ref_phase_*``, the interval ends, p, e and E16, unchanged in every cycle. The servo therefore makes no phase error of it in any state: the loop keeps its state and its lock, no loop update is added or dropped, and the DAC word does not move. A timestamp whose word arrives in cycle c holds the seconds of T(c), that is the old count when c < J and the new one when c >= J, with J the cycle in which the step takes effect. Only the seconds of REF_TS show the step. When the servo's own acquisition step meets the software step, the time base takes the software step first and holds the servo's, as above.

Loop update
~~~~~~~~~~~

Every used timestamp in TRACK and LOCKED that is not out of range updates the loop:

.. code-block:: none

   i = round(KI·e32, KI_SHIFT)
   p = round(KP·e32, KP_SHIFT)
   u = I - 256·p                               (I before this update)
   I = I                  if u > 2^36 - 1 and i < 0
   I = I                  if u < 0 and i > 0
   I = clamp(I - 256·i)   otherwise
   W = clamp20(floor((I - 256·p) / 2^16))
   avg = avg + floor((W·2^16 - avg) / 2^AVG_LOG2)

and W is sent to the DAC. Here round(x, s) is x for s = 0 and floor((x + 2^(s-1)) / 2^s) otherwise, clamp limits I to 0 to 2^36 - 1 and clamp20 limits W to 0 to 2^20 - 1. The products are exact (a 16-bit unsigned gain times a 32-bit signed error), and i, p and the frequency correction are in units of 2^-8 DAC LSB. i and p are saturated to 38 bits, -2^37 to 2^37 - 1, before they are used. I is the frequency word in DAC LSBs with 16 fraction bits. The average is the DAC word with 16 fraction bits, and DAC_AVG reads floor(avg / 2^16).

Integration stops in the direction of saturation (conditional integration). u is the word the proportional term alone would make from the integrator before the update, in the same units as I. It is formed exactly, as a 48-bit signed value, with no rounding. When u lies above 2^36 - 1, floor(u / 2^16) would clamp to 2^20 - 1, and an integral term that raises I (i < 0) is not applied. When u is negative the word would clamp to 0, and an integral term that lowers I (i > 0) is not applied. In both cases I keeps its value, and an integral term of the other sign, or any term while u lies from 0 to 2^36 - 1, is applied and clamped as before. u exactly at 0 or at 2^36 - 1 is not saturated. The word W of the update is formed from the I that results either way. The clamp of I itself still holds the integrator within the DAC range.

The frequency correction in acquisition has no proportional term (u = I, which is never saturated), so the rule never holds it.

A used timestamp that is out of range makes no loop update. The servo returns to ACQ_FIRST with it as the first edge, and LOCKED falls if it was set.

Lock
~~~~

In TRACK the servo counts consecutive intervals whose used timestamp is under threshold. A used timestamp that is not under threshold, or an interval end of an interval with no used timestamp, sets the count to 0. When the count reaches max(LOCK_COUNT, 1) the servo enters LOCKED. In LOCKED a used timestamp that is not under threshold returns it to TRACK with the count at 0. The loop update of that timestamp is made either way.

Once locked, a timestamp outside the window is counted as outside and ignored, and only a timestamp in the window can be used. A second timestamp in the window in the same interval is counted as doubled and ignored. In TRACK, where there is no window, every timestamp after the first of an interval is doubled.

Missing intervals and holdover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The servo counts consecutive missing intervals in TRACK, LOCKED and the three acquisition states, whatever HOLDOVER is. In TRACK and LOCKED an interval with no used timestamp is counted as missing at its end. An interval that ends in ACQ_WAIT or ACQ_SECOND has had no used timestamp, so it is also counted as missing. An interval that ends in ACQ_FIRST has had its first edge and is not missing. Each missing interval raises the missing event. The count is set to 0 when the loop becomes active and by every used timestamp. STEP and HOLDOVER count nothing. STEP is entered with a used timestamp, so the count is 0 when the interval end that leaves STEP starts the first counted interval. A missing interval does not drop the lock.

When the count reaches max(LOSS_COUNT, 1) in any of these states, the servo enters HOLDOVER: I is set to avg, the word floor(avg / 2^16) is sent to the DAC, REF_LOST is set and the reference-loss event is raised, so CNT_REF_LOSS counts it and IRQ REF_LOSS is set. LOCKED falls if it was set. This holds whether or not the loop has locked before. With no reference at all, REF_LOST is therefore set at the max(LOSS_COUNT, 1)-th interval end handled in ACQ_WAIT (see Latency), and the first of them counts even when the loop became active late in its interval. This also happens with a working reference: when the loop becomes active after the edge of an interval and before its end, that interval end is counted as missing, and with LOSS_COUNT at 0 or 1 it alone enters HOLDOVER. Keep LOSS_COUNT at 2 or more to avoid a loss at every such start. Note that a timestamp arriving in the cycle of the interval end that reaches the count belongs to the next interval and is taken in HOLDOVER as a return, so ref_loss and ref_return pulse in the same cycle and REF_LOST stays 0.

The word sent on entry to HOLDOVER is the averaged word, and what the average holds depends on how far the loop got. When the loop becomes active, avg is set to D·2^16, and a frequency correction sets it to W·2^16. A loss before the first frequency correction of a cold start therefore sends D again, the word the loop started from, so the DAC word does not change. A loss after a frequency correction and before any loop update sends the corrected word W. After loop updates the word is their average, as in TRACK, which also holds in an acquisition started by an out-of-range timestamp.

In HOLDOVER the interval ends are not counted. The first timestamp of any interval is taken as the return of the reference: REF_LOST clears, the ref_return event is raised, the count of missing intervals is set to 0 and the servo reacquires from ACQ_FIRST with that timestamp as the first edge. The acquisition starts from I = avg, makes its own frequency correction and step, and clears HOLDOVER at the frequency correction. A reference that returns for one edge and is lost again before its acquisition pair is complete is counted as above and enters HOLDOVER again with the same averaged word. The same happens after every further return that fails.

Turning the loop off and on
~~~~~~~~~~~~~~~~~~~~~~~~~~~

When LOOP_EN is cleared or DAC_MANUAL is set, the servo goes to OFF. Every flag clears, and lock_lost is raised if LOCKED was set. No further loop word is sent, a word of the loop that was waiting for the DAC is dropped, and a frame already started is completed. The DAC keeps the last word it received until software writes DAC_WORD with DAC_MANUAL set. When the loop becomes active again it starts a fresh acquisition from that word, as above. PHASE_ERR and DAC_AVG keep their values while the servo is OFF, and DAC_AVG reads 0 until the loop has first been active.

Events
------

=============  ============================================================================================================
Event          Raised when
=============  ============================================================================================================
glitch         The front end rejects a pulse shorter than GLITCH_MIN, in any state
doubled        A timestamp is doubled in TRACK or LOCKED
missing        An interval ends with no used timestamp in TRACK or LOCKED, or in ACQ_WAIT or ACQ_SECOND
outside        A timestamp is outside the window in LOCKED
ref_loss       The servo enters HOLDOVER, from TRACK, LOCKED or an acquisition state
lock_gained    LOCKED rises
lock_lost      LOCKED falls, for any reason (threshold, out of range, reference loss, loop off)
ref_return     A timestamp arrives in HOLDOVER
ts_new         A timestamp arrives, in any state
=============  ============================================================================================================

Each event drives its counter and interrupt in the control unit (registers section). Two events can pulse in the same cycle, for example ref_loss and lock_lost.

Latency
-------

Let t be the arrival cycle of a timestamp and E an interval end. A timestamp is handled in the state that holds in cycle t + 3, and an interval end in the state of cycle E + 3. When the loop becomes active in cycle c (the first cycle in which it reads active), the servo is in ACQ_WAIT from cycle c + 1, so the first timestamp it can use arrives in cycle c - 2 or later. When the loop becomes inactive, with c the first cycle in which it reads inactive, a timestamp with t + 3 = c or an interval end with E + 3 = c is ignored, although the old state still holds in c. It makes no step, no DAC word and no event of its own, and PHASE_ERR keeps its value.

=====================================================  ==========================================
Effect                                                 Cycle
=====================================================  ==========================================
Events, flags and state change caused by a timestamp   t + 4
PHASE_ERR (``servo_status_o.phase_err``)               t + 4
``servo_step_o.valid`` of the acquisition step         s = t + 4
Events, flags and state change at an interval end      E + 4
Flags and state after the loop becomes inactive        c + 1, c the first cycle it reads inactive
DAC word of a loop update or frequency correction      frame requested in t + 16
DAC word on entry to HOLDOVER                          frame requested in E + 5
DAC_AVG after a loop update                            t + 19
DAC_AVG after the frequency correction                 t + 17
=====================================================  ==========================================

A frame requested in cycle w starts as a DAC write in cycle w (see `VCXO DAC interface`_) when ``dac_busy`` is 0. Otherwise the word waits until the DAC is idle, and a newer loop word replaces a waiting one. The DAC word takes effect at the plant when ``dac_sync_no`` rises, 50·H cycles after the frame started (H = DAC_DIV + 1).

VCXO DAC interface
------------------

A frame sends 24 bits, MSB first: four zero bits and then the 20-bit word. ``dac_sdin_o`` changes on the rising edge of ``dac_sclk_o`` and the DAC samples it on the falling edge. ``dac_sclk_o`` idles low, ``dac_sync_no`` idles high and ``dac_sdin_o`` idles low. Each half period of the serial clock is H = DAC_DIV + 1 cycles.

A cycle w in which a write is requested and ``dac_busy`` is 0 starts a frame with the requested word as it stands in cycle w. Software requests a write through ``servo_regs_i.dac_write``, which the control unit raises only while DAC_MANUAL is 1, with ``servo_regs_i.dac_word``. The loop requests its own words while it is active. A software write while ``dac_busy`` is 1 is ignored.

================================  ==========================================================
Cycle                             Pins
================================  ==========================================================
w + 1                             ``dac_sync_no`` falls, ``dac_busy`` rises
w + 1 + (2k + 1)·H, k = 0 to 23   ``dac_sclk_o`` rises and ``dac_sdin_o`` takes frame bit 23 - k
w + 1 + (2k + 2)·H                ``dac_sclk_o`` falls, the DAC samples bit 23 - k
w + 1 + 49·H                      ``dac_sync_no`` rises, ``dac_sdin_o`` returns to 0
w + 1 + 50·H                      ``dac_busy`` falls, a new write is accepted in this cycle
================================  ==========================================================

Recommended settings
--------------------

The settings below put both closed-loop poles near 0.75 per interval for the plant above (loop gain 0.5 for the proportional term and 1/16 for the integral term) and make the frequency correction remove the measured offset in one step. They scale with R because the phase moved by one DAC LSB grows with the interval.

=============  ======================  ======================
Register       REF_INTERVAL = 1 ms     REF_INTERVAL = 1 s
=============  ======================  ======================
SERVO_KP       26214 (0x6666)          26844 (0x68DC)
SERVO_KI       3277 (0x0CCD)           3355 (0x0D1B)
SERVO_SHIFT    0x40808                 0x61212
SERVO_FREQ     0x8CCCD                 0x12D1B7
LOCK_THRESH    256 (1 ns)              2560 (10 ns)
LOCK_COUNT     8                       8
LOSS_COUNT     3                       3
ACCEPT_WIN     100 ns                  1000 ns
GLITCH_MIN     8                       8
=============  ======================  ======================

At 1 ms KP_SHIFT, KI_SHIFT and FREQ_SHIFT are 8 and AVG_LOG2 is 4. At 1 s the three shifts are 18 and AVG_LOG2 is 6. One LSB moves the phase by 1.25 units of 2^-16 ns per interval at 1 ms, so the gains are KP = 0.4, KI = 0.05 and FREQ_GAIN = 0.8 DAC LSB per 2^-16 ns, each written as a 16-bit value over 2^16 in units of 2^-8 LSB. At 1 s each is 1,000 times smaller and is scaled by 2^10 into its shift. For other intervals scale the gains by 1 ms / R through the shifts. Intervals down to about 2 µs fit the 16-bit gains. Set the registers before LOOP_EN, and set SERVO_FREQ to 0 to acquire on phase alone.

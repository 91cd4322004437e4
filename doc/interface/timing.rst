Timing
======

The time base keeps TAI time in the block's own clock, the pulse scheduler launches pulses on a grid in that time, and the PPS servo timestamps the reference PPS against it and drives the VCXO DAC. All three run on ``clk_i``. This section gives every rule that you can observe at their ports and at the top-level pins ``pps_out_ser_o``, ``launch_ser_o``, ``pps_ref_des_i`` and the DAC pins.

In this section T(c) is the value of ``time_o`` in cycle c, A is the addend (ADDEND_NS + ADDEND_FRAC·2^-32 ns), and a bin is A/8, which is 234.375 ps at the product addend. Serializer and deserializer words carry their earliest bin at index 0, as everywhere in the block.

Time base
---------

Ports
~~~~~

====================  ===  ============  ================================================================
Port                  Dir  Type          Function
====================  ===  ============  ================================================================
clk_i                 in   logic         Sample clock
rst_ni                in   logic         Asynchronous reset, active low
tb_regs_i             in   tb_regs_t     ADDEND, REF_INTERVAL, PPS_WIDTH, SER_LATENCY, DES_LATENCY
sw_step_i             in   step_t        Step command from the registers, valid for one cycle
servo_step_i          in   step_t        Step command from the servo, valid for one cycle
time_o                out  tai_t         Current time T(c): seconds, nanoseconds, fraction
step_o                out  step_t        Applied step, valid for one cycle (see `Time steps`_)
ref_phase_ns_o        out  30 bits       T(c) modulo REF_INTERVAL, whole nanoseconds
ref_phase_frac_o      out  32 bits       T(c) modulo REF_INTERVAL, fraction
step_busy_o           out  logic         A step or a resynchronization is in progress
pps_out_ser_o         out  8 bits        Output PPS word to the external serializer
====================  ===  ============  ================================================================

Every output is driven from a register.

Counting
~~~~~~~~

Time is 48-bit seconds, 30-bit nanoseconds (0 to 10^9 - 1) and a 32-bit fraction in 2^-32 ns. In every cycle c without a step, T(c+1) = T(c) + A(c - 3), where A(c - 3) is the addend that was on ``tb_regs_i`` three cycles earlier. The fraction carries into the nanoseconds and the nanoseconds roll over into the seconds at 10^9. The seconds wrap modulo 2^48. After reset T is 0 in exactly the four cycles R to R + 3, where R is the first cycle after reset as defined in the sample path section, and T(R + 4) = A. With a constant ADDEND and no step, T(R + 3 + n) = n·A. T(c) is the time of bin 0 of the words on the serializer ports in cycle c, so bin j of that word is at T(c) + j·A/8 on the block's port timeline.

ADDEND must lie from 1 ns to below 8 ns. Change it only while the scheduler is disarmed and no step is in progress, because the scheduler's countdown and a pending step both assume the addend that was current when they started. A change during a step makes the stepped time wrong by up to 64 times the change.

Time steps
~~~~~~~~~~

A step request is a cycle r in which ``sw_step_i.valid`` or ``servo_step_i.valid`` is 1 and ``step_busy_o`` is 0. When both are valid in that cycle the software step is taken and the servo step is ignored. A request in a cycle in which ``step_busy_o`` is 1 is ignored. A request whose nanoseconds field has a magnitude of 10^9 or more is taken as a step of zero, so ``step_busy_o`` rises as below but ``step_o`` stays invalid and the time is not stepped. The step amount is Δ = sec·10^9 + ns + frac·2^-32 ns, with sec and ns signed and frac unsigned.

=============================  ==============================================================
Cycle                          What happens
=============================  ==============================================================
r                              Request accepted. The request fields are sampled in this cycle.
r + 1 to r + 63                ``step_busy_o`` is 1.
r + 57                         ``step_o.valid`` is 1 and ``step_o`` holds the request fields unchanged.
r + 64 (cycle J)               The step takes effect: T(J) = T(J-1) + A + Δ.
=============================  ==============================================================

The step may carry the time across a seconds rollover in either direction, and any later rollover follows from the new value. ``step_o`` is valid seven cycles before J (StepNotice), so the scheduler can apply the step to its own countdown before it decides the first launch that leaves in the new time. Between two steps, time never decreases.

A change of REF_INTERVAL, SER_LATENCY or ADDEND starts a resynchronization of the reference phase and the output PPS, and so does leaving reset. It runs exactly like a step with Δ = 0 and no ``step_o``, so ``step_busy_o`` is 1 for 63 cycles and the new values apply from cycle J. It starts in the first cycle in which ``step_busy_o`` is 0 and the addend has been the same on ``tb_regs_i`` for the last three cycles. A step request in that cycle takes precedence and resynchronizes as well. Until the first resynchronization after reset has ended, ``ref_phase_*`` are 0 and no PPS is sent.

Reference phase
~~~~~~~~~~~~~~~

``ref_phase_ns_o`` and ``ref_phase_frac_o`` in cycle c hold T(c) modulo REF_INTERVAL, where the seconds count as multiples of 10^9 ns. REF_INTERVAL must divide 10^9 and be at least 1,000 ns. With any other value the phase and the PPS are undefined.

Output PPS
~~~~~~~~~~

The output PPS marks every reference boundary, that is, every time B whose nanoseconds are a multiple of REF_INTERVAL and whose fraction is 0. The rising edge of boundary B is placed in bin j of the word on ``pps_out_ser_o`` in cycle c such that

.. code-block:: none

   T(c) + (j + SER_LATENCY)·A/8  <=  B - e  <  T(c) + (j + 1 + SER_LATENCY)·A/8

where e is below 2^-32 ns and comes from rounding the lead up to the fraction's resolution. The edge leaves the external serializer's pin at most one bin before B and never after it. The output stays high for PPS_WIDTH bins from the edge, across word boundaries, and is low otherwise. PPS_WIDTH 0 sends no PPS. The bin before every edge is low, so a pulse that would reach the next edge ends one bin before it. This happens at short intervals, for example with the reset PPS_WIDTH of 4,267 bins and a REF_INTERVAL of 1,000 ns, whose edges are 4,266 or 4,267 bins apart at the product addend. A boundary that a forward step jumps over is not marked, and a boundary that a backward step passes again is marked again.

Pulse scheduler
---------------

Ports
~~~~~

====================  ===  ================  ================================================================
Port                  Dir  Type              Function
====================  ===  ================  ================================================================
clk_i                 in   logic             Sample clock
rst_ni                in   logic             Asynchronous reset, active low
time_i                in   tai_t             T(c) from the time base
step_i                in   step_t            Applied step from the time base
tb_regs_i             in   tb_regs_t         ADDEND and SER_LATENCY
sched_cmd_i           in   sched_cmd_t       ARM with T0, DISARM, each valid for one cycle
ring_i                in   ring_t            Configuration ring
ring_cur_idx_i        in   ring_idx_t        Ring entry of the pulse to be launched next
servo_status_i        in   servo_status_t    Locked, holdover and reference-lost flags
launch_ser_o          out  8 bits            Launch gate word to the external serializer
launch_o              out  launch_t          Launch event
launch_desc_o         out  launch_desc_t     Launch descriptor towards the packer
sched_status_o        out  sched_status_t    Armed, grid index of the last launch
sched_events_o        out  sched_events_t    One-cycle event strobes
====================  ===  ================  ================================================================

Every output is driven from a register.

Grid and launch edge
~~~~~~~~~~~~~~~~~~~~

Grid point k is at t_k = T0 + P_0 + ... + P_(k-1). P_n is the period (``period_ns`` + ``period_frac``·2^-32 ns) of the ring entry of the n-th launched pulse, and it sets every interval from that launch up to the next launch, including intervals of skipped grid points in between. The scheduler reads the period through ``ring_cur_idx_i`` five cycles before ``launch_o`` and the gate width and ring index two cycles before it, so ``ring_cur_idx_i`` and the entry it selects must be stable over those cycles. Before the first launch the entry captured at arming is used.

The launch edge of grid point t_k is placed in bin j of the word on ``launch_ser_o`` in cycle c such that

.. code-block:: none

   T(c) + (j + SER_LATENCY)·A/8  <=  t_k - e  <  T(c) + (j + 1 + SER_LATENCY)·A/8

where e is below 2^-32 ns, as for the PPS. The edge therefore reaches the external serializer's pin within one bin before the grid time. In cycle c ``launch_o.valid`` is 1, ``launch_o.ser_bin`` is j and ``launch_o.ring_idx`` is ``ring_cur_idx_i`` as sampled two cycles earlier. ``sched_events_o.launched`` is 1 in the same cycle, and ``sched_status_o.pulse_index`` takes the grid index k from that cycle on.

The gate is high from the edge for ``gate_bins`` bins of the launched pulse's ring entry, across word boundaries, and low otherwise. A gate in progress always finishes, even when the scheduler is disarmed.

Launch descriptor
~~~~~~~~~~~~~~~~~

``launch_desc_o`` is valid for one cycle, three cycles after ``launch_o.valid``, with the same ring index. Its time is taken from T(c) of the launch cycle c, so it is right also for a launch next to a step.

In the table, P = T(c) + (j + SER_LATENCY)·A/8 is the exact start of the edge's serializer bin at the pin, before any rounding.

================  ===========================================================================
Field             Value
================  ===========================================================================
pulse_index       Grid index k
sec, ns           P rounded down to the ns
residual          (t_k - e) - P in 2^-16 ns, rounded down
locked            ``servo_status_i.locked`` in the launch decision cycle
holdover          ``servo_status_i.holdover`` in the launch decision cycle
ref_lost          ``servo_status_i.ref_lost`` in the launch decision cycle
================  ===========================================================================

The residual is the grid time less the start of the edge's serializer bin, as in the trace header, and it is not measured from the rounded time in sec and ns. By the launch rule it lies from 0 to below A/8, which is 0 to 15,359 at the product addend. The grid time is therefore P plus the residual, to within 2^-16 ns.

Arming
~~~~~~

``sched_cmd_i.arm`` in cycle s arms the scheduler with T0 = (``t0_sec``, ``t0_ns``, fraction 0) and the ring entry at ``ring_cur_idx_i``. The scheduler samples T(s) and accepts the arm when 4,096 ns ≤ T0 - T(s) < 10^9 ns. Otherwise, or when ``step_i`` was valid in any cycle from s - 6 to s + 9, or when the scheduler is already armed, the arm is refused: ``sched_events_o.arm_refused`` pulses in cycle s + 10 and the scheduler stays as it was. An accepted arm sets ``sched_status_o.armed`` from cycle s + 10. The first grid point is k = 0 at T0. An arm command while an arm is in progress is ignored.

``sched_cmd_i.disarm`` in cycle d clears ``armed`` from cycle d + 1 and cancels an arm in progress without an event. A launch decided before cycle d still leaves, so ``launch_o`` can be valid in cycles d and d + 1 but never after. Only a disarmed scheduler can be armed again.

Skipped grid points
~~~~~~~~~~~~~~~~~~~

A grid point is skipped, counted with one ``sched_events_o.launch_skipped`` pulse and its index k still used up, when

* its edge would lie fewer than floor(8·P/A) bins after the edge of the previous launch, where P is the period of that launch's pulse. The spacing is counted in bins on the port timeline, as 8 times the cycle difference plus the difference of the bins. The first launch after arming has no such check.
* the scheduler decides it while a step is waiting to be applied to its countdown. A step is applied in cycle J - 4, or, when a launch is decided in that cycle, in the cycle after that launch, so this only happens when the step reaches the scheduler while it is adding periods for passed grid points (below).
* it has passed, for example after a forward step. The scheduler then adds one period per cycle, one skip per cycle, until the next grid point lies ahead.

In the absence of steps and addend changes no grid point is skipped, because the bin spacing of two consecutive edges is never less than floor(8·P/A).

Time steps
~~~~~~~~~~

A step moves the time, not the grid. A backward step makes the next launch later and a forward step makes it sooner or skips grid points as above. The scheduler rejects a step when Δ + A, rounded down to the ns, lies outside -2^30 + 1 to 2^30 - 1, when the seconds field is outside -1 to 1, or when the previous step has not yet been applied to its countdown (this only happens while it is catching up on passed grid points). It then disarms, and ``sched_events_o.step_disarm`` pulses, three cycles after ``step_i.valid``, with ``armed`` low from the same cycle. A launch decided before the step is applied is placed in the time before the step, and every later launch in the stepped time, so every edge satisfies the launch rule above. A disarmed scheduler ignores steps.

PPS servo front end
-------------------

Ports
~~~~~

====================  ===  ================  ================================================================
Port                  Dir  Type              Function
====================  ===  ================  ================================================================
clk_i                 in   logic             Sample clock
rst_ni                in   logic             Asynchronous reset, active low
pps_ref_des_i         in   8 bits            Reference PPS word from the external deserializer
time_i                in   tai_t             T(c) from the time base
ref_phase_ns_i        in   30 bits           Reference phase, unused in this release
ref_phase_frac_i      in   32 bits           Reference phase, unused in this release
tb_regs_i             in   tb_regs_t         ADDEND and DES_LATENCY
servo_regs_i          in   servo_regs_t      GLITCH_MIN, DAC_WORD, DAC_DIV, DAC write strobe
servo_step_o          out  step_t            Step command, never valid in this release
servo_status_o        out  servo_status_t    Timestamp and DAC status
servo_events_o        out  servo_events_t    One-cycle event strobes
dac_sclk_o            out  logic             DAC serial clock
dac_sync_no           out  logic             DAC frame select, active low
dac_sdin_o            out  logic             DAC serial data
====================  ===  ================  ================================================================

Every output is driven from a register. In this release the loop is not built. ``servo_step_o`` is never valid, ``locked``, ``holdover``, ``ref_lost``, ``phase_err`` and ``dac_avg`` are 0, and the events ``doubled``, ``missing``, ``outside``, ``ref_loss``, ``lock_gained`` and ``lock_lost`` never pulse.

Edge detection and glitch filter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Bin j of the word on ``pps_ref_des_i`` in cycle c is a rising edge when it is 1 and the bin before it (bin j - 1, or bin 7 of the word of cycle c - 1) is 0. Only the first rising edge of a word is considered. The edge starts a pulse, which is accepted once the input has been 1 for W = max(GLITCH_MIN, 1) consecutive bins from the edge (the edge bin included). The pulse ends in the first word, from the edge's word on, that holds a 0 after the edge. If it ends before it is accepted, it is a glitch: ``servo_events_o.glitch`` pulses in cycle e + 2, where e is the cycle of the word in which it ended, and nothing is stored.

After a pulse has ended, the front end looks for the next rising edge from the word after the one in which it ended. It also waits for the pulse's timestamp to be stored or dropped, so it starts no earlier than the word of cycle max(c + 8, q + 2) after an accepted pulse and max(c + 8, e + 2) after a glitch (c and q as below). A rising edge in an earlier word, including the rest of the word in which the pulse ended, is not seen.

Timestamp
~~~~~~~~~

The timestamp of an accepted pulse whose edge is in bin j of the word of cycle c is the time of the edge at the deserializer's pin:

.. code-block:: none

   ts = T(c) + (j - DES_LATENCY)·A/8,  rounded down to 2^-32 ns

The block computes it from T(c + 3), that is T(c + 3) - (24 + DES_LATENCY - j)·A/8, so it is exact only while no step takes effect in cycles c + 1 to c + 3 and the addend does not change. ``servo_status_o.ref_ts`` takes the new value, ``servo_status_o.ts_valid`` is set and stays set until reset, and ``servo_events_o.ts_new`` pulses, all in cycle max(c + 9, q + 3), where q is the cycle of the word that completes W bins.

VCXO DAC interface
~~~~~~~~~~~~~~~~~~

A frame sends 24 bits, MSB first: four zero bits and then the 20-bit word. ``dac_sdin_o`` changes on the rising edge of ``dac_sclk_o`` and the DAC samples it on the falling edge. ``dac_sclk_o`` idles low, ``dac_sync_no`` idles high and ``dac_sdin_o`` idles low. Each half period of the serial clock is H = DAC_DIV + 1 cycles.

A cycle w in which ``servo_regs_i.dac_write`` is 1 and ``dac_busy`` is 0 starts a frame with ``servo_regs_i.dac_word`` as sampled in cycle w. A write while ``dac_busy`` is 1 is ignored.

================================  ==========================================================
Cycle                             Pins
================================  ==========================================================
w + 1                             ``dac_sync_no`` falls, ``dac_busy`` rises
w + 1 + (2k + 1)·H, k = 0 to 23   ``dac_sclk_o`` rises and ``dac_sdin_o`` takes frame bit 23 - k
w + 1 + (2k + 2)·H                ``dac_sclk_o`` falls, the DAC samples bit 23 - k
w + 1 + 49·H                      ``dac_sync_no`` rises, ``dac_sdin_o`` returns to 0
w + 1 + 50·H                      ``dac_busy`` falls, a new write is accepted in this cycle
================================  ==========================================================

Latencies
---------

The block refers every time to the pins of the external parts. Two registers hold their latencies in bins, and the block's own latencies are fixed.

=========================  =====  ==========================================================================
Constant                   Bins   Meaning
=========================  =====  ==========================================================================
PpsInLatencyBins           24     From a reference word on ``pps_ref_des_i`` to the cycle whose T is used for its timestamp
PpsOutLatencyBins          16     From the cycle whose T places a PPS edge to its word on ``pps_out_ser_o``
LaunchOutLatencyBins       16     From the cycle whose T places a launch edge to its word on ``launch_ser_o``
=========================  =====  ==========================================================================

The output PPS and the launch logic therefore lead by (16 + SER_LATENCY)·A/8, and a timestamp is corrected by (24 + DES_LATENCY)·A/8. With these leads, the formulas above hold at the pins.

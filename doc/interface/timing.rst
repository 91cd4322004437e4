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

Time is 48-bit seconds, 30-bit nanoseconds (0 to 10^9 - 1) and a 32-bit fraction in 2^-32 ns. In every cycle c without a step, T(c+1) = T(c) + A(c - 3), where A(c - 3) is the addend that was on ``tb_regs_i`` three cycles earlier. The fraction carries into the nanoseconds and the nanoseconds roll over into the seconds at 10^9. The seconds wrap modulo 2^48. After reset T is 0 in exactly the four cycles R to R + 3, where R is the first cycle after reset as defined at the start of the interface specification, and T(R + 4) = A. With a constant ADDEND and no step, T(R + 3 + n) = n·A. T(c) is the time of bin 0 of the words on the serializer ports in cycle c, so bin j of that word is at T(c) + j·A/8 on the block's port timeline.

ADDEND must lie from 1 ns to below 8 ns. The scheduler forms its countdown and its launch lead from ADDEND and SER_LATENCY at ARM, and the servo front end uses ADDEND and DES_LATENCY for every timestamp. The control therefore refuses a write to ADDEND_NS, ADDEND_FRAC, SER_LATENCY or DES_LATENCY with PSLVERR while the scheduler is armed, while an ARM is in progress or while SERVO_CTRL.LOOP_EN is 1, and a write to REF_INTERVAL while LOOP_EN is 1 (register section), and the write has no effect. A write that is taken in access cycle a reaches ``tb_regs_i`` in cycle a + 1 and applies as follows.

============  ==========================================================================================
Register      Applies to
============  ==========================================================================================
ADDEND        The time from the increment T(a + 5) - T(a + 4) on, by the counting rule above. It also starts a resynchronization.
SER_LATENCY   The output PPS from cycle J of the resynchronization that the change starts, and the launches from the next ARM.
DES_LATENCY   Timestamps of reference edges whose word arrives in cycle a + 64 or later. An edge whose word arrives earlier can use either value.
============  ==========================================================================================

A step or resynchronization predicts the time at its cycle J from the addend it started with, so the control also refuses a write to ADDEND_NS or ADDEND_FRAC while STATUS.STEP_BUSY is 1. A write that is taken just before STATUS.STEP_BUSY rises restarts the sequence, as described under `Time steps`_.

Time steps
~~~~~~~~~~

The time base takes a step request in a cycle r in which ``step_busy_o`` is 0, and it never drops a request that it cannot take at once:

* The control holds a software request on ``sw_step_i``, valid and with its fields unchanged, until the time base takes it. ``sw_step_i.valid`` therefore falls in cycle r + 1. A software request is taken before a servo request in the same cycle.
* A servo request is valid for one cycle. When it finds ``step_busy_o`` at 1, or meets a software request in the same cycle, the time base holds it and takes it in the first cycle in which ``step_busy_o`` is 0 and no software request is present. One servo request is held at a time, and a servo request that arrives while one is held is ignored.

``step_busy_o`` is also 1 in the first three cycles after reset, R to R + 2, while the addend passes through the time base's own delay registers. A request in those cycles waits as above and is taken in R + 3 at the earliest, together with the resynchronization that leaving reset starts.

A request whose nanoseconds field has a magnitude of 10^9 or more is taken as a step of zero, so ``step_busy_o`` rises as below but ``step_o`` stays invalid and the time is not stepped. The step amount is Δ = sec·10^9 + ns + frac·2^-32 ns, with sec and ns signed and frac unsigned.

=============================  ==============================================================
Cycle                          What happens
=============================  ==============================================================
r                              Request accepted. The request fields are sampled in this cycle.
r + 1 to r + 63                ``step_busy_o`` is 1.
r + 57                         ``step_o.valid`` is 1 and ``step_o`` holds the request fields unchanged.
r + 64 (cycle J)               The step takes effect: T(J) = T(J-1) + A + Δ.
=============================  ==============================================================

A sequence runs on A(r - 3), the addend that the counter uses in cycle r. When the addend on ``tb_regs_i`` in any cycle from r - 2 to r + 2 differs from A(r - 3), the sequence is restarted. The restart takes place in r + 1 when the difference lies in r - 2 to r + 1, and in r + 2 otherwise. The request is kept and ``step_busy_o`` stays 1. The sequence then starts again in the first cycle r' after the restart in which the addend on ``tb_regs_i`` is the same as in each of the three cycles before it. It samples the time, the addend, REF_INTERVAL and SER_LATENCY in r' but keeps the step fields of r, and the table above applies from r', so ``step_o`` is valid in r' + 57 and J = r' + 64. ``step_busy_o`` is 1 from r + 1 to J - 1 without a gap. Under the control's write rules the writes that cause a restart are those to ADDEND_NS or ADDEND_FRAC taken in access cycles r - 3 to r + 1, because STATUS.STEP_BUSY still reads 0 in cycle r. A sequence is then restarted at most once, r' is at most r + 5 and J is at most r + 69, and T(J) = T(J-1) + A + Δ holds with A the addend that the counter uses in cycle J - 1.

The step may carry the time across a seconds rollover in either direction, and any later rollover follows from the new value. ``step_o`` is valid seven cycles before J (StepNotice), so the scheduler can apply the step to its own countdown before it decides the first launch that leaves in the new time. Between two steps, time never decreases.

Software sees the request through STATUS.STEP_BUSY, which reads 1 while the control holds a software request or ``step_busy_o`` is 1, as they stand in the setup cycle of the read. A CMD.STEP write is refused with PSLVERR when STATUS.STEP_BUSY is 1 in its setup cycle, or when SERVO_CTRL.LOOP_EN is 1 and STEP_NS or STEP_FRAC is not 0, and a CMD.STEP that is not refused always takes effect. Its request reaches the time base in cycle a + 1, where a is the access cycle of the write. On a free time base r = a + 1 and J = a + 65, or J = a + 67 when an ADDEND write in the transfer just before (access cycle a - 2) restarts the step. A resynchronization or a servo step that starts in the setup or access cycle of the write delays it until ``step_busy_o`` falls, so J lies from a + 65 to a + 130. The time base samples STEP_SEC, STEP_NS and STEP_FRAC in cycle r, so do not write them while STATUS.STEP_BUSY is 1.

A change of REF_INTERVAL, SER_LATENCY or ADDEND starts a resynchronization of the reference phase and the output PPS, and so does leaving reset. It runs exactly like a step with Δ = 0 and no ``step_o``, restart included, so ``step_busy_o`` is 1 for 63 cycles, or until J - 1 after a restart, and the new values apply from cycle J. It starts in the first cycle in which ``step_busy_o`` is 0 and the addend on ``tb_regs_i`` is the same as in each of the three cycles before it. After a write to ADDEND taken in access cycle a, with no other sequence in the way, that cycle is a + 4. A step request in that cycle takes precedence and resynchronizes as well. After a change of REF_INTERVAL, ``ref_phase_*`` follow the old interval up to cycle J - 1 and the new one from cycle J on. Likewise the PPS marks the boundaries of the old interval in the words on ``pps_out_ser_o`` up to cycle J - 1, and every boundary of the new interval whose edge falls in the word of cycle J or later. Until the first resynchronization after reset has ended, ``ref_phase_*`` are 0 and no PPS is sent.

Reference phase
~~~~~~~~~~~~~~~

``ref_phase_ns_o`` and ``ref_phase_frac_o`` in cycle c hold T(c) modulo REF_INTERVAL, where the seconds count as multiples of 10^9 ns. This holds in the cycles after an ADDEND write as well. REF_INTERVAL must divide 10^9 and be at least 1,000 ns. With any other value the phase and the PPS are undefined.

Output PPS
~~~~~~~~~~

The output PPS marks every reference boundary, that is, every time B whose nanoseconds are a multiple of REF_INTERVAL and whose fraction is 0. The rising edge of boundary B is placed in bin j of the word on ``pps_out_ser_o`` in cycle c such that

.. code-block:: none

   T(c) + (j + SER_LATENCY)·A/8  <=  B - e  <  T(c) + (j + 1 + SER_LATENCY)·A/8

where e is below 2^-32 ns and comes from rounding the lead up to the fraction's resolution. The edge leaves the external serializer's pin at most one bin before B and never after it. The output stays high for PPS_WIDTH bins from the edge, across word boundaries, and is low otherwise. Each pulse takes its width when its edge is placed, so a PPS_WIDTH write taken in access cycle a sets the width of every edge whose word is on ``pps_out_ser_o`` in cycle a + 3 or later, and a pulse that has already started keeps its width. With PPS_WIDTH 0 no edge is placed, and a pulse of an earlier, wider setting that is still high at the next boundary runs on to its full width. The bin before every edge is low, so a pulse that would reach the next edge ends one bin before it. This happens at short intervals, for example with the reset PPS_WIDTH of 4,267 bins and a REF_INTERVAL of 1,000 ns, whose edges are 4,266 or 4,267 bins apart at the product addend. A boundary that a forward step jumps over is not marked, and a boundary that a backward step passes again is marked again.

The rule above holds while the PPS and the time use one addend. After an ADDEND write taken in access cycle a, the PPS keeps the lead of the old addend A_o until cycle J of the resynchronization that the write starts, while the time already advances by the new addend A. Until J, the rising edge of boundary B is placed in bin j of the word on ``pps_out_ser_o`` in cycle c such that

.. code-block:: none

   T(c - 2) + (16 + SER_LATENCY)·A_o/8 + j·A_c/8  <=  B - e  <  T(c - 2) + (16 + SER_LATENCY)·A_o/8 + (j + 1)·A_c/8

where A_c = T(c - 1) - T(c - 2). With one addend this is the rule above. For words up to cycle a + 4 it is the rule above with A_o, and from cycle a + 6 on it is the rule above as if the boundary were B + (16 + SER_LATENCY)·(A - A_o)/8, so the edge leaves the pin late by that amount when the addend increases and early when it decreases, for example 52 ns late for a change from 2.875 to 4.875 ns with SER_LATENCY at 192. The word in cycle a + 5 follows the rule above with A_o as if the boundary were B + A - A_o. Every boundary whose edge falls before J is marked once. From cycle J the rule above holds with the new addend. Because a boundary is marked before J with the old lead and from J with the new one, a boundary whose edge falls near J can be marked twice after a decrease of the addend, or not at all after an increase. An edge in bin 7 of the word in cycle J - 1 is cleared when the word in cycle J has an edge in bin 0, because the bin before every edge is low. After a decrease such an edge can belong to the boundary that cycle J marks again, which is then marked once, in cycle J.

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

Grid point k is at t_k = T0 + P_0 + ... + P_(k-1). P_n is the period (``period_ns`` + ``period_frac``·2^-32 ns) of the ring entry of the n-th launched pulse, and it sets every interval from that launch up to the next launch, including intervals of skipped grid points in between. The scheduler reads the period through ``ring_cur_idx_i`` 53 cycles before ``launch_o`` and the gate width and ring index two cycles before it, so ``ring_cur_idx_i`` and the entry it selects must be stable from 53 cycles to two cycles before ``launch_o``. The control writes the ring only in the cycle after a launch and at an ARM, so this holds in the block. Before the first launch the entry captured at arming is used.

The launch edge of grid point t_k is placed in bin j of the word on ``launch_ser_o`` in cycle c such that

.. code-block:: none

   T(c) + (j + SER_LATENCY)·A/8  <=  t_k - e  <  T(c) + (j + 1 + SER_LATENCY)·A/8

where e is below 2^-32 ns, as for the PPS. The edge therefore reaches the external serializer's pin within one bin before the grid time. In cycle c ``launch_o.valid`` is 1, ``launch_o.ser_bin`` is j and ``launch_o.ring_idx`` is ``ring_cur_idx_i`` as sampled two cycles earlier. ``sched_events_o.launched`` is 1 in the same cycle, and ``sched_status_o.pulse_index`` takes the grid index k from that cycle on.

The gate is high from the edge for ``gate_bins`` bins of the launched pulse's ring entry, across word boundaries, and low otherwise. A gate in progress always finishes, even when the scheduler is disarmed.

Launch descriptor
~~~~~~~~~~~~~~~~~

``launch_desc_o`` is valid for one cycle, three cycles after ``launch_o.valid``, with the same ring index. Its time is taken from T(c) of the launch cycle c, so it is right also for a launch next to a step. Its flags are sampled in cycle c - 2, the cycle in which ``ring_cur_idx_i`` is sampled for ``launch_o.ring_idx``, so a flag that changes in cycle c - 2 reaches the descriptor and one that changes in c - 1 does not.

In the table, P = T(c) + (j + SER_LATENCY)·A/8 is the exact start of the edge's serializer bin at the pin, before any rounding.

================  ===========================================================================
Field             Value
================  ===========================================================================
pulse_index       Grid index k
sec, ns           P rounded down to the ns
residual          t_k - P in 2^-16 ns, rounded down
locked            ``servo_status_i.locked`` in cycle c - 2
holdover          ``servo_status_i.holdover`` in cycle c - 2
ref_lost          ``servo_status_i.ref_lost`` in cycle c - 2
================  ===========================================================================

The residual is the grid time less the start of the edge's serializer bin, as in the trace header, and it is not measured from the rounded time in sec and ns. By the launch rule it lies from 0 to A/8, which is 0 to 15,359 at the product addend, where e is 0. The grid time is therefore P plus the residual, to within 2^-16 ns.

Arming
~~~~~~

``sched_cmd_i.arm`` in cycle s arms the scheduler with T0 = (``t0_sec``, ``t0_ns``, fraction 0) and the ring entry at ``ring_cur_idx_i``. The scheduler samples T(s) and accepts the arm when 4,096 ns ≤ T0 - T(s) < 10^9 ns. Otherwise, or when ``step_i`` was valid in any cycle from s - 6 to s + 9, or when the scheduler is already armed, the arm is refused: ``sched_events_o.arm_refused`` pulses in cycle s + 10 and the scheduler stays as it was. An accepted arm sets ``sched_status_o.armed`` from cycle s + 10. The first grid point is k = 0 at T0. An arm command while an arm is in progress is ignored.

``sched_cmd_i.disarm`` in cycle d clears ``armed`` from cycle d + 1 and cancels an arm in progress without an event. A launch decided before cycle d still leaves, so ``launch_o`` can be valid in cycles d and d + 1 but never after. Only a disarmed scheduler can be armed again.

Skipped grid points
~~~~~~~~~~~~~~~~~~~

A grid point is skipped, counted with one ``sched_events_o.launch_skipped`` pulse and its index k still used up, when

* its edge would lie fewer than floor(8·P/A) bins after the edge of the previous launch, where P is the period of that launch's pulse. The spacing is counted in bins on the port timeline, as 8 times the cycle difference plus the difference of the bins. The first launch after arming has no such check.
* it has passed, for example after a forward step. The scheduler then adds one period per cycle, one skip per cycle, until the next grid point lies ahead.

In the absence of steps and addend changes no grid point is skipped, because the bin spacing of two consecutive edges is never less than floor(8·P/A).

Steps and the grid
~~~~~~~~~~~~~~~~~~

A step moves the time, not the grid. A backward step makes the next launch later and a forward step makes it sooner or skips grid points as above. The scheduler applies a step to its countdown in cycle J - 4, or, when a launch is decided in that cycle, in the cycle after that launch. This holds also while it is adding periods for passed grid points, so a grid point is skipped as passed only when it lies behind the time after every step that has reached the scheduler. For example, a backward step that arrives while the scheduler passes the grid points jumped over by an earlier forward step ends the passing at the first grid point not yet passed that lies ahead in the time after both steps. Grid points passed before a backward step stay skipped when it brings them ahead again.

The scheduler rejects a step when Δ + A, rounded down to the ns, lies outside -2^30 + 1 to 2^30 - 1, or when the seconds field is outside -1 to 1. It also rejects a step that would leave the next grid point more than 2^30 ns away, that is, when R - Δ lies outside -2^30 to 2^30 ns. Here R is the time from T(J - 6) to the grid point that the scheduler counts down to in cycle J - 6 (the first one neither launched nor skipped by then), less the output lead (16 + SER_LATENCY)·A/8. R is negative while the scheduler passes grid points. The comparison is made on whole nanoseconds and can be off by a few addends, so keep R - Δ at least 100 ns from the limits where the outcome matters. A second forward step of 0.7 s that arrives while the scheduler still passes the grid points of a first one is rejected in this way, and so is a second backward step of 0.7 s. On a rejected step the scheduler disarms, and ``sched_events_o.step_disarm`` pulses, three cycles after ``step_i.valid``, with ``armed`` low from the same cycle. A launch decided before the step is applied is placed in the time before the step, and every later launch in the stepped time, so every edge satisfies the launch rule above. A disarmed scheduler ignores steps.

PPS servo
---------

The reference timestamp, the glitch filter, the VCXO DAC interface and the loop are specified in the PPS servo section. The servo reads T(c) and ``ref_phase_*`` from the time base and commands its steps through ``servo_step_i`` as described above.

Latencies
---------

The block refers every time to the pins of the external parts. Two registers hold their latencies in bins, and the block's own latencies are fixed.

=========================  =====  ==========================================================================
Constant                   Bins   Meaning
=========================  =====  ==========================================================================
PpsOutLatencyBins          16     From the cycle whose T places a PPS edge to its word on ``pps_out_ser_o``
LaunchOutLatencyBins       16     From the cycle whose T places a launch edge to its word on ``launch_ser_o``
=========================  =====  ==========================================================================

The output PPS and the launch logic therefore lead by (16 + SER_LATENCY)·A/8. A timestamp is taken from T of the cycle of its own word and corrected by DES_LATENCY·A/8. With these corrections, the formulas above hold at the pins.

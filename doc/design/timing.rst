Timing design
=============

The time base, the pulse scheduler and the PPS servo front end share one idea: every recurrence that must run once per cycle is kept to a single carry chain, and everything that is wider or needs a decision is either prepared a cycle ahead or computed over many cycles in a sequence that the rest of the design never waits for. The port behaviour is in the interface specification, and this page describes how the units reach it.

Time counter
------------

The counter holds seconds, nanoseconds and the fraction as separate registers. The fraction adds the addend every cycle. Its carry into the nanoseconds is not taken from that add but from a register, ``carry_q``, which holds the carry of the current cycle's fraction add and is itself computed one cycle ahead from ``frac_q + A(c) + A(c+1)`` in a 34-bit add. The addend reaches the counter through three registers so that both A(c) and A(c+1) are known, and the look-ahead stays exact across a change of ADDEND. The nanoseconds then add ``A.ns + carry_q`` with the carry as a carry-in, so each cycle has one 32-bit add for the fraction, one 30-bit add for the nanoseconds and one 34-bit look-ahead add, all in parallel.

The rollover at 10^9 is decided a cycle ahead as well. Because 10^9 is a multiple of 64, the counter keeps a flag, ``top_q``, that is set when the nanoseconds lie in the last 64 ns block of the second. The flag for the next cycle needs only two 24-bit equality compares on the current value and the carry out of the low six bits. Inside that block the wrap is the carry out of a 7-bit add of the low bits, and the wrapped value is simply those low bits, so the seconds increment follows a 7-bit add and never a 30-bit compare. The incremented seconds are kept ready in a register of their own, which is loaded with a step and counts up at each wrap. When the 48-bit increment is computed in the cycle of the wrap, synthesis merges it with the wrap select into one carry chain behind the wrap decision, which costs the time base about 240 ps of slack in ``make synth``. Assertions check both flags against their definitions in every cycle, and that the time never decreases except in the cycle that loads a step.

Steps and resynchronization
---------------------------

A step is never added to the running counter. The unit instead predicts the whole time at the step's cycle J, V = T(r) + Δ + 64·A, where 64·A is the addend shifted by six bits, and loads V into the counter at the edge that starts cycle J. The prediction runs in ``jd_tb_step`` as a fixed sequence counted from the request. A change of REF_INTERVAL, SER_LATENCY or ADDEND runs the same sequence with Δ = 0, because each of them changes the phase countdowns below.

==========  ==========================================================================
Cycle       Work
==========  ==========================================================================
r           Request, time, addend and interval sampled
r + 1       Fraction plus step fraction
r + 2       Plus the fraction of the 64-cycle run
r + 3       Nanoseconds plus step nanoseconds and the first fraction carry
r + 4       Plus the run's nanoseconds and the second fraction carry
r + 5, 6    The sum minus 10^9, taken when not negative, twice, for a seconds adjustment of up to +2
r + 7       The sum plus 10^9, taken with an adjustment of -1 when the sum is negative
r + 8       Start of the modulo reduction
r + 9..38   Nanoseconds of V modulo REF_INTERVAL, one quotient bit per cycle
r + 39      Phase countdown nanoseconds R - (V mod R), output lead rounded up to 2^-32 ns
r + 40      Phase countdown fraction
r + 41..43  PPS countdown, the phase countdown minus the lead, wrapped into the interval
r + 44, 45  Low and high 24 seconds bits plus the step seconds
r + 46, 47  Seconds adjusted, low and high half
r + 48      Rollover flag of V
r + 56      ``step_o`` registered, valid in r + 57
r + 60, 61  PPS countdown placed and loaded
r + 61, 62  Phase countdown placed and loaded
r + 63      Time loaded, valid from cycle J = r + 64
==========  ==========================================================================

The time at the request, the step and the run can add up to almost 2·10^9 ns, for example a step of 999,999,954 ns just before a seconds rollover, so 10^9 is subtracted up to twice and the seconds are adjusted by up to +2.

A servo request that cannot start at once, because the sequence is running or a software request has the cycle, is kept in a one-entry register and offered again in every cycle until it starts. The software request needs no such register, because the control keeps ``sw_step_i`` valid until the sequence starts, and STATUS.STEP_BUSY covers that wait.

The run of 64 addends is correct only if the counter uses the sampled addend in every cycle up to J - 1. The control refuses ADDEND writes while STATUS.STEP_BUSY is 1, but ``step_busy_o`` rises only in r + 1, so a write set up in r is still taken and reaches ``tb_regs_i`` in r + 2, and a write taken a few cycles before r can still be in the three delay registers. In r + 1 and r + 2 the time base therefore compares the register and its three delayed copies with the sampled addend. On a difference it clears the sequence count and sets ``retry_q``, which keeps ``step_busy_o`` at 1 and makes the sequence start again, with the request it already holds, in the first cycle in which the register and the delay registers agree. Every write that can cause this lands by r + 2, so the new start samples the final addend and a second restart cannot happen (assertion ``a_retry_once``). From r + 3 on, ``a_addend_held`` checks that the addend stays the sampled one. The compare is four 37-bit equalities on registers feeding two small registers, which is short next to the 1,875 ps period, and the normal path keeps its 64-cycle latency.

For the first three cycles after reset a 2-bit counter keeps ``step_busy_o`` at 1 and holds off any sequence. The addend reaches the third delay register only in R + 3, and a sequence started earlier would predict the run with an addend of 0 and load a time that lies behind the running one.

Every add of the sequence runs on one 33-bit adder, one operation per cycle, and the sequence count selects its operands and the register that takes the sum. A subtraction adds the inverted operand with a carry-in of 1, so bit 32 of the sum is the borrow or the sign. The reduction subtracts the interval, shifted down by one bit each cycle, whenever bit 32 shows that it fits, so there is no divider. The 48-bit seconds add is split into two halves with the carry kept in bit 24 of the low half. The arithmetic ends in cycle r + 48, well before the loads, so sharing the adder costs the step no latency. Only the round-up of the output lead keeps an adder of its own, because the lead can change between two cycles of the sequence. The carry look-ahead of the counter is recomputed at the load from the loaded fraction and the addend of cycle J.

Countdowns
----------

``jd_tb_countdown`` is shared by the PPS, the reference phase and the scheduler. It holds a signed 32-bit nanosecond count, a fraction and a pending carry from the fraction into the nanoseconds, so each cycle is one 32-bit fraction add and one 32-bit add with a carry-in. The operand is minus the addend in a normal cycle, the interval minus the addend in the cycle of an event or while the count is negative, and a replacement operand for a step in the scheduler.

The event decision is made one cycle ahead. Eight times the count is compared with nine bounds, which tells whether the next count lands in [0, A) and in which eighth of A it lands. That eighth is the serializer bin. The compare is 43 bits wide (eight integer nanoseconds, the fraction and three bits for the eighths), and the count first passes a check that its upper bits are zero, so a large count never reaches the comparators. The placement functions are in ``jd_tb_pkg``, and the comparators sit in the unit that owns the countdown, which passes their verdict to ``jd_tb_countdown`` as ``next_place_i``. The scheduler compares with the addend multiples 8A to 16A from ``jd_tb_multiples``, which has two registered stages and changes only with ADDEND. Its ``First`` parameter leaves out the multiples below it. The scheduler sets it to 8, and the servo front end keeps all 17.

The time base must stay exact while ADDEND changes under a running count, so its bounds follow the addend cycle by cycle. Let A(x) be the addend on ``tb_regs_i`` in cycle x. The counter takes T(t+1) = T(t) + A(t-3), and the PPS count steps by the same -A(t-3). A hit in cycle t+1 must mean that count(t+1) lies in [0, A(t-2)), because A(t-2) is the step from t+1 to t+2 and the event operand in t+1 is REF_INTERVAL - A(t-2). Its bin is the eighth of A(t-2) in which the count lies. The PPS count of cycle t is therefore compared with A(t-3) + k·A(t-2)/8 for k = 0 to 8. ``jd_tb_window`` forms these bounds in two registered stages from ``addend1_q`` and ``tb_regs_i.addend``. For each k the first stage registers A(t-3) plus the part of k·A(t-2)/8 for bits 2 and 3 of k, and apart from it the part for bits 0 and 1, and the second stage adds the two.

The phase countdown runs one cycle ahead of the time and holds count(t) = B - T(t+1) for the next boundary B, so its tick in cycle t is -A(t-2). It takes this tick and its event operand from ``addend1_q``, one register earlier than the PPS countdown. It needs no bin, so ``place_count_range`` compares its count with two bounds only, A(t-2) and A(t-2) + A(t-1). The upper bound is registered as ``phase_pair_q`` from ``addend1_q`` and ``tb_regs_i.addend``. The phase is formed as R - count with a single 30-bit add, with R - 1 held in a register for the one case that needs it, so the registered phase output matches ``time_o`` in every cycle, also while the addend changes.

After an ADDEND write the PPS count keeps the lead of the old addend until the cycle J of the resynchronization that the write starts, while the time runs on the new addend. Because each decision uses the addends of its own cycles, every boundary is still marked once before J, and the edges move by (16 + SER_LATENCY)·(A - A_o)/8 as the interface specification gives. The load at J brings the new lead.

A load sets the count to a value and the decision register to that value's own placement. The loaded value lands in the first cycle, so it must be placed in [0, A) and not one addend later. The unit adds the first bound to the value and compares the sum with the same nine bounds. The bounds less the first are the eighths of A(t-2), so this gives the verdict against 0 to A(t-2) bit for bit. This is what lets the time base switch the PPS and phase countdowns to the new time exactly at the first word that the new time affects. The addend is constant from r - 3 to J - 1 of every sequence that reaches its loads, so the bounds of the preload cycle are those of the loaded count's first step.

A load happens once per step or arm, so its placement does not get comparators of its own. The time base places the PPS load in cycle r + 60 and the phase load in r + 61 with one shared set of nine comparators, and holds each verdict in a 4-bit register until its load in the next cycle. The step sequence keeps both values stable from r + 44 to the loads, and assertions check that the two placements never meet and that each value is unchanged at its load.

The PPS countdown runs two cycles ahead of the port and includes SER_LATENCY bins, so its event cycle is two cycles before the word and the pulse generator and the port register fill those two cycles. Each event operand takes its interval from a register of its own (``x_event_interval_q``, ``phase_event_interval_q``), which is loaded in the preload cycle, one cycle before its count. The operand formed in the load cycle therefore holds the new interval, so the first event after the load adds the new REF_INTERVAL even when the count hits in its first cycle. ``a_x_event_interval`` and ``a_phase_event_interval`` check that each of these registers holds the loaded interval in its count's load cycle. The phase output takes its interval from ``phase_interval_q``, which is loaded with the count, and the port lags that register by one cycle, so the range assertion on the port compares with the interval of the cycle before.

``jd_tb_pulse_word`` turns an event and its bin into the high bins of the serializer words. At short intervals a long PPS can still be high when the next edge comes. The generator then keeps the old pulse only up to two bins before the new edge. For an edge in bin 0 the bin to clear is bin 7 of the previous word, which has already left the generator, so the time base clears it in the port register.

Pulse scheduler
---------------

The scheduler decides every launch LaunchLeadCycles = 48 cycles before the gate path of release 1.0 would, so that the chirp generator can start its waveform in time. The countdown therefore runs 48 cycles ahead: in every cycle c it holds the count that the release 1.0 countdown held in cycle c + 48, and its decisions, skips and step checks are those of release 1.0 moved 48 cycles earlier. Everything at the gate port, the launch event, the descriptor, the status and the events is then produced in its release 1.0 cycle from a held copy of the decision, as described under `Launch lead`_.

The countdown holds the time from T(c + 48) to the next grid point less the output lead, (16 + SER_LATENCY)·A/8, rounded up to 2^-32 ns. The lead comes from ``jd_tb_scale``, a shift-and-add multiplier that takes nine cycles and runs continuously, so its product follows a change of its inputs within 20 cycles and is 0 for the first 20 cycles after reset. At a launch the event operand is the period of the current ring entry minus the addend, prepared from the ring in three registered stages. It is also latched as the operand for skipped grid points until the next launch.

Arming takes nine steps: the seconds are compared with T and T + 1, the nanosecond difference is formed, the range is checked on it, and the lead, the fraction of T and 58 addends (the ten cycles until the load and the launch lead) are subtracted with one add per stage. The 58 addends come from a second ``jd_tb_scale`` with the constant factor 464 bins, whose product is exact in 2^-32 ns. The start nanoseconds take the borrow of the negated fraction as a missing carry-in, so one add gives them. In cycle s + 8 eight times the start value plus 8A is registered, and in cycle s + 9 it is placed and loaded. The placement in s + 9 uses the countdown's own comparators, which select the start value in place of the count in that cycle when the scheduler is disarmed. A disarmed countdown is vetoed in every cycle and is reloaded by the arm, so its own verdict is not needed then, and an arm can load only when ``armed`` is 0 in the load cycle. The multiples of s + 8 and s + 9 are the same because ADDEND cannot change during an arm (see the ADDEND rule in the timing section of the interface specification).

The countdown takes its steps from ``step_notice_i``, which the time base gives 55 cycles before the time changes, in cycle J - 55. Over three stages the scheduler forms -(Δ + A) and checks the range, and the countdown takes that value as its operand in place of the normal one in cycle J - 52, which is cycle J - 4 of the gate path. The gate path runs two cycles ahead of the port, so from gate-path cycle J - 3 on its decisions are for words in the stepped time, while the decision of gate-path cycle J - 4 itself still predicts the old count and is for the word of cycle J - 1, which is in the old time. Both are therefore right without any correction. When the old count predicts a launch for that cycle, the operand waits until the cycle after that launch, which is far from any other grid point. The step operand has priority over the period that is added for a passed grid point, so a step that arrives while the count is negative is applied in gate-path cycle J - 4 like any other, and the count decides which grid points have passed in the stepped time. The grid index is not advanced in that cycle.

Steps can follow each other into the countdown while it is still negative, so the range check also looks at the count. In the first of the three stages the unit forms the count less the step's nanoseconds, a 34-bit subtract into a register, and the second stage rejects the step when that value lies outside ±2^30 ns. The count moves by at most three periods between that sample and the cycle that applies the step, and periods are below 2^24 ns, so the count stays well inside its signed 32-bit range. A rejected step stops the countdown at once, so no later launch or skip is decided, but ``armed`` falls and ``step_disarm`` pulses only 48 cycles later, in cycle J - 4, when the gate path of release 1.0 would have rejected it. ``jd_sched_notice`` counts the age of the latest notice and releases the rejection at age 50.

A step whose notice comes before the arm loads the countdown, but whose ``step_o`` comes when the scheduler is already armed, belongs to the grid that the arm starts, because release 1.0 applies every step whose ``step_o`` finds it armed. Such a notice arrives up to 38 cycles before ``sched_cmd_i.arm``. ``jd_sched_notice`` therefore keeps the latest notice, counts its age and sums one addend per cycle from it. When the arm loads the countdown and the notice is at most 47 cycles old, the notice is passed to the step stages in the load cycle as if it had just arrived. The first stage forms the operands of a fresh notice from ``step_notice_i`` and takes those of the held notice ready from ``jd_sched_notice``, which keeps the held nanoseconds with the seconds already folded in and forms the seconds check and the fraction plus the addend from its registers. The choice between the two is made at the register inputs, behind the adds, by the registered state of the arm sequence. The load decision is not used for it, because it also depends on the disarm and step inputs. A choice ahead of the 33-bit adds, even from registered state, put the arm count in front of their carry chains and failed slow-corner setup in a synthesis of the whole design. The loaded count then lies k addends later than the count that release 1.0 checked, where k is the age, so the held notice subtracts the whole nanoseconds of the summed addends from the step before the range check. The check then differs from release 1.0 only by the carry of the dropped fraction, at most 1 ns, which the specification's margin of 100 ns covers. The step itself is applied up to 47 cycles later in the countdown's time than release 1.0 applied it. That changes nothing as long as no grid point is decided or skipped in between, which holds because the first grid point lies at least 4,096 ns after the arm's time sample. A forward step of more than about 3,300 ns can break this, see `Known limitations`_.

The spacing rule needs floor(8·P/A), which a restoring divider computes in 28 cycles after each launch with a 37-bit compare per cycle. Its result, adjusted by the previous launch's bin, is split into a cycle count and a bin, so the check against the cycles since the last launch is one 33-bit compare and a 3-bit compare, in parallel with the placement. The check vetoes the decision, and the grid point then passes and is counted by the negative-count rule like any other skipped point.

The descriptor takes T in the cycle of ``launch_o``, so a step between the decision and the port cannot affect it, and adds (SER_LATENCY + bin)·A/8 in 2^-35 ns units. The 45-bit offset is formed a cycle earlier from the bin, and the fraction carry, the nanoseconds and the rollover with the seconds increment take one stage each. The nanosecond stage also registers the sum less one second, whose sign then selects between the two sums and between the seconds and the seconds plus one, so that no comparison sits in front of the seconds increment. The residual is eight times the count at the launch less the bin's multiple of A, shifted to 2^-16 ns. The count is short of the grid time by the part of a 2^-35 ns unit that the lead lost when it was rounded up to 2^-32 ns, so those three bits, (-lead) mod 8, go into the low bits of the shifted count, which are otherwise zero. This costs no adder, and it keeps the residual from reading one LSB low.

The scheduler forms no multiples below 8A either, so the descriptor takes the bin's multiple as (bin + 8)A less 8A. The offset adds (bin + 8)A and subtracts 8A, and the residual adds 8A and subtracts (bin + 8)A. Both come to the same 45-bit values as with the bin's own multiple.

Launch lead
~~~~~~~~~~~

``jd_sched_lead`` holds the decided launch (its bin, grid index and the count's low bits for the residual) for 48 cycles and hands it to the gate path in the cycle in which release 1.0 decided it, two cycles before ``launch_o``. The gate word, the launch event, ``launched`` and the descriptor then run through the pipeline of release 1.0 unchanged, and the gate width, the ring index and the servo flags are still read in that cycle. Launches are at least floor(8·P/A) bins apart and P is at least 10,000 ns, so one held launch is enough, and an assertion checks that a decision never finds one held. A skipped grid point is passed through a 48-bit shift register for the same reason, because skips can come in every cycle while the scheduler passes grid points.

``gen_launch_o`` leaves two cycles after the decision, with the ring index of ``ring_cur_idx_i`` in the decision cycle. A disarm in cycle d drops the held launch unless it is handed over in a cycle before d, which is the release 1.0 rule that ``launch_o`` can still come in cycles d and d + 1. When ``gen_launch_o`` has already left, the drop pulses ``gen_cancel_o`` in cycle d + 1. A disarm in the cycle between the decision and ``gen_launch_o`` suppresses ``gen_launch_o`` instead. The disarm also clears the skip register except for the skip of cycle d itself, which release 1.0 still counts.

In chirp mode the gate word is 16·CHIRP_BINS bins long instead of GATE_BINS, both taken from the ring entry in the hand-over cycle.

The countdown reads the period of the launched pulse three cycles before its decision, which is 53 cycles before ``launch_o`` instead of the five of release 1.0. A step checked in the 48 cycles after a decision needs the period of that launch in its range check, and the old read cycle would deliver it only after the check, so the read moves with the decision. The control writes the ring only in the cycle after a launch and at an arm, and launches are more than 1,000 cycles apart, so the entry is the same in both cycles and no port shows the difference.

PPS servo front end
-------------------

``jd_servo_edge`` registers the deserializer word with the last bin of the previous word, so a rising edge across a word boundary is found. A priority encoder gives the first edge, and the run of ones from it or from bin 0 gives the pulse width in the current word. A 9-bit counter carries the width across words until it reaches GLITCH_MIN or the pulse ends. The timestamp pipeline takes T of the word's own cycle from a three-stage delay of ``time_i``, so a step next to the edge cannot reach the timestamp. It subtracts (DES_LATENCY - j)·A/8, rounded up as a signed value, and handles the borrow or carry into the seconds, one add per stage. It holds one result until the pulse is accepted or dropped, which is why a new edge is not looked for until then.

``jd_servo_dac`` counts half periods of DAC_DIV + 1 cycles. It drives SCLK, SYNC_N and SDIN from registers that change only at the start of a half period.

Adds wider than 32 bits
-----------------------

The rule of one 32-bit add per stage is kept on every per-cycle path of the counter and the countdowns. These adds and compares are wider.

===========================================  =====  ================================================
Path                                         Bits   Note
===========================================  =====  ================================================
Time counter carry look-ahead                34     Register to register, in parallel with the fraction add
Countdown placement compare                  43     Nine compares in parallel, upper bits gated by a zero check
Addend multiples                             45     Changes only with ADDEND
PPS placement bounds                         45     Two stages, the first from ``tb_regs_i``
Phase placement upper bound                  45     One add from ``tb_regs_i`` into a register
Lead multiplier accumulator                  45     Changes only with ADDEND and the latencies
Lead round-up in the step sequence           45     Once per step or resynchronization
Load placement, value plus 8A                43     Once per step, resynchronization or arm
Descriptor and timestamp offsets             45     Once per launch or reference pulse
Scheduler count less the step                34     Registered, once per step
Launch lead multiplier accumulator           45     Changes only with ADDEND
Spacing divider                              37     One compare and subtract per cycle for 28 cycles
===========================================  =====  ================================================

The results below come from ``make synth`` with JD_DESIGN set to the unit, after synthesis with ideal clocks and with inputs and outputs given 30 % of the 1,875 ps period. Neither unit has a failing endpoint at either corner, and both have 67.2 ps of WC hold slack and 30.8 ps of BC hold slack. The cell count is the total of the synthesized hierarchy. The time base's row is of the RTL before its countdowns were judged against the addends of their own cycles, and the time base was not synthesized alone again. Its layout on the current RTL is given under Layouts of the units in the Synthesis and layout chapter.

==================  ======  ===============  ===============  ==========================================================
Unit                Cells   WC setup (ps)    BC setup (ps)    Worst WC path
==================  ======  ===============  ===============  ==========================================================
jd_time_base        18,930  327.0            930.1            Step sequence count to the shared load placement register
jd_pulse_scheduler  22,431  136.9            758.8            Countdown count to the grid index increment
==================  ======  ===============  ===============  ==========================================================

The scheduler's grid index is a 48-bit increment. It is enabled from registers only and held at 0 while the scheduler is disarmed, because an enable from the disarm or arm inputs was placed ahead of its carry chain by synthesis and failed by 134 ps. Its enable, which comes from the count, is still merged into the carry chain, so its slack depends on the mapping. Two runs that differed only in the first step stage gave it +302.0 ps and +136.9 ps.

In the first step stage the worst path starts at ``step_notice_i`` and has +154.3 ps with the 30 % input budget, and the worst path from a register has +1,118.0 ps. With the choice of the held notice ahead of the adds, the stage had +149.7 ps from the arm sequence count alone and failed by 12.2 ps in a synthesis of the whole design.

Known limitations
-----------------

* A step notice held across an arm that is k cycles old in the load cycle (k from 1 to 47) reaches the countdown k cycles later in the countdown's own time than release 1.0 applies the step. This matters only for a forward step of about 3,300 ns or more, which brings a grid point due or past within those k cycles. A grid point that release 1.0 launches in that gap is skipped as passed instead, and every ``launch_skipped`` pulse of a run of passed grid points comes k cycles later than in release 1.0, so a disarm or a refused step during the run leaves up to k of them uncounted. The pulse after the run is placed correctly, unless release 1.0 launches it within k cycles of the run's end, in which case it is skipped too. The range check of a held step can also differ from release 1.0 by 1 ns.
* The timing section of the interface specification says that the period is read five cycles before ``launch_o``. It is read 53 cycles before, as given under `Launch lead`_.
* The arm placement in cycle s + 9 and the descriptor offset use multiples of a later cycle than the value they go with. They are exact only while ADDEND is constant, which the control ensures while the scheduler is armed or arming. A bench that drives the scheduler alone must do the same.
* The time base's hold of a servo step is tested by forcing its servo request port at the top level, not with a step made by the servo loop itself.
* The units are exercised by the top-level timing tests, and by no unit testbench of their own.

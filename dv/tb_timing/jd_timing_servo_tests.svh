// Servo loop and write refusal tests

localparam logic [11:0] RegId = 12'h000;
localparam logic [11:0] RegWriteRefusal = 12'h028;
localparam logic [11:0] RegLoopAddendNs = 12'h0A0;
localparam logic [11:0] RegLoopAddendFrac = 12'h0A4;
localparam logic [11:0] RegAcceptWin = 12'h110;
localparam logic [11:0] RegServoKp = 12'h114;
localparam logic [11:0] RegServoKi = 12'h118;
localparam logic [11:0] RegLockThresh = 12'h11C;
localparam logic [11:0] RegLockCount = 12'h120;
localparam logic [11:0] RegLossCount = 12'h124;
localparam logic [11:0] RegPhaseErr = 12'h138;
localparam logic [11:0] RegServoShift = 12'h140;
localparam logic [11:0] RegServoFreq = 12'h144;
localparam logic [11:0] RegCntRefLoss = 12'h234;
localparam logic [11:0] RegCntMissing = 12'h240;
localparam logic [11:0] RegCntLockGained = 12'h248;
localparam logic [11:0] RegCntLockLost = 12'h24C;
localparam logic [11:0] RegCntRefReturn = 12'h250;

localparam int IrqRefLoss = 15;
localparam int IrqLockLost = 21;
localparam int IrqRefReturn = 25;

localparam int StatusArmed = 2;
localparam int StatusApplyPending = 3;
localparam int StatusLocked = 4;
localparam int StatusHoldover = 5;
localparam int StatusRefLost = 6;
localparam int StatusStepBusy = 10;

localparam logic [2:0] ReasonArmed = 3'b001;
localparam logic [2:0] ReasonLoop = 3'b010;
localparam logic [2:0] ReasonBusy = 3'b100;

function automatic logic [31:0] refusal(logic [11:0] addr, logic [2:0] reasons);
  return {4'h0, addr, 13'h0, reasons};
endfunction

int refusal_checks = 0;

task automatic expect_refusal(logic [31:0] expected, string what);
  logic [31:0] value;
  refusal_checks++;
  rd(RegWriteRefusal, value);
  check(value == expected, $sformatf("%s: WRITE_REFUSAL 0x%08h, expected 0x%08h", what, value, expected));
endtask

task automatic status_bit(int index, output bit value);
  logic [31:0] status;
  rd(RegStatus, status);
  value = status[index];
endtask

// Write a register while its rules refuse it: PSLVERR, the value kept and WRITE_REFUSAL loaded
task automatic refused_write(logic [11:0] addr, logic [31:0] data, logic [2:0] reasons, string what);
  logic [31:0] value_before, value_after;
  rd(addr, value_before);
  wr_expect_err(addr, data);
  rd(addr, value_after);
  check(value_after == value_before, $sformatf("%s: register 0x%03h reads 0x%08h after a refused write, was 0x%08h", what,
                                   addr, value_after, value_before));
  expect_refusal(refusal(addr, reasons), what);
endtask

// Write a register that must be taken, and leave WRITE_REFUSAL as it was
task automatic taken_write(logic [11:0] addr, logic [31:0] data, string what);
  logic [31:0] refusal_before, value;
  rd(RegWriteRefusal, refusal_before);
  wr(addr, data);
  rd(addr, value);
  check(value == data, $sformatf("%s: register 0x%03h reads 0x%08h after writing 0x%08h", what, addr, value,
                                 data));
  expect_refusal(refusal_before, $sformatf("%s, taken", what));
endtask

// Addend of 2 ns, so that every timestamp and boundary lies on whole serializer bins
task automatic set_whole_addend();
  wr(RegLoopAddendNs, 2);
  wr(RegLoopAddendFrac, 0);
  time_model.addend = tfix_t'(2) <<< 32;
  wait_cycles(200);
  calibrate();
endtask

// Cycle in which the loop reads active, the GLITCH_MIN and LOSS_COUNT that start_loop writes
longint loop_on_cycle;
localparam int LoopGlitchMin = 8;
localparam int LoopLossCount = 3;

// Servo settings of the 1 ms recommendation, at a short interval, with edges on the block's boundaries
task automatic start_loop(longint interval_ns);
  logic [31:0] rdata;
  bit err;
  longint access;
  wr(RegRefInterval, 32'(interval_ns));
  auto_interval_ns = interval_ns;
  wr(RegServoKp, 26214);
  wr(RegServoKi, 3277);
  wr(RegServoShift, 32'h40808);
  wr(RegServoFreq, 32'h8CCCD);
  wr(RegLockThresh, 256);
  wr(RegLockCount, 8);
  wr(RegLossCount, LoopLossCount);
  wr(RegAcceptWin, 1000);
  wr(RegGlitchMin, LoopGlitchMin);
  wait_cycles(200);
  auto_des_latency = 0;
  auto_error = 0;
  auto_ref = 1;

  // The register holds the new value from the cycle after the access cycle
  apb(1, RegServoCtrl, 1, rdata, err, access);
  check(!err, "SERVO_CTRL write answered PSLVERR");
  loop_on_cycle = access + 1;
endtask

// Wait until the block's time has passed a value, by the time model
task automatic wait_until_time(tfix_t target);
  tfix_t now = time_model.at(cycle);
  if (target > now) wait_cycles(longint'((target - now) / time_model.addend) + 1);
endtask

// Poll STATUS.LOCKED, for at most a number of intervals
task automatic wait_locked(longint interval_ns, int intervals, output bit locked);
  longint start = cycle;
  longint limit = longint'(real'(interval_ns) * real'(intervals) / 1.875);
  do begin
    wait_cycles(500);
    status_bit(StatusLocked, locked);
  end while (!locked && cycle - start < limit);
  check(locked, $sformatf("not locked within %0d intervals", intervals));
  if (locked) $display("[%0d] locked %0d cycles after the loop was turned on", cycle, cycle - start);
endtask

// Watch STATUS.LOCKED for a number of cycles and count the reads that show it low
task automatic watch_lock(longint cycles, output int low_reads);
  longint start = cycle;
  bit locked;
  low_reads = 0;
  while (cycle - start < cycles) begin
    status_bit(StatusLocked, locked);
    if (!locked) low_reads++;
    wait_cycles(150);
  end
endtask

// Every DAC frame since a given one holds the same word
function automatic void check_frames_steady(int first, string what);
  for (int f = first; f < dac_dec.frames.size(); f++) begin
    check(dac_dec.frames[f] == dac_dec.frames[first - 1],
          $sformatf("%s: DAC frame %0d is 0x%06h, the word before was 0x%06h", what, f, dac_dec.frames[f],
                    dac_dec.frames[first - 1]));
  end
endfunction

// Whole-second steps while locked are taken and leave the loop alone; a sub-second step is refused
task automatic test_loop_whole_step();
  longint interval_ns = 10_000;
  longint interval_cycles = 5_000;
  longint l, h;
  bit locked, irq_lost;
  int low_reads, frames;
  logic [31:0] value, lock_lost, sec_lo;
  tfix_t time_before, time_after;
  longint c_before, c_after;
  set_whole_addend();
  start_loop(interval_ns);
  wait_locked(interval_ns, 40, locked);
  if (!locked) return;
  wait_cycles(5 * interval_cycles);
  calibrate();
  clear_irq();
  frames = dac_dec.frames.size();
  check(frames > 2, $sformatf("only %0d DAC frames while locking", frames));
  rd(RegPhaseErr, value);
  check(value == 0, $sformatf("PHASE_ERR %0d with edges on the boundaries", $signed(value)));

  // One second forward, then back
  for (int i = 0; i < 2; i++) begin
    longint seconds = (i == 0) ? 1 : -1;
    $display("[%0d] step of %0d s with the loop locked", cycle, seconds);
    do_step(seconds * 64'sd1_000_000_000, l, h);
    watch_lock(6 * interval_cycles, low_reads);
    check(low_reads == 0, $sformatf("LOCKED read 0 %0d times after a step of %0d s", low_reads, seconds));
    rd(RegPhaseErr, value);
    check(value == 0, $sformatf("PHASE_ERR %0d after a step of %0d s", $signed(value), seconds));
    rd(RegRefTsSecLo, value);
    rd(RegTimeSecLo, sec_lo);
    check(value == sec_lo, $sformatf("REF_TS in second %0d, time in second %0d after a step of %0d s", value,
                                     sec_lo, seconds));
  end
  irq_bit(IrqLockLost, irq_lost);
  rd(RegCntLockLost, lock_lost);
  check(!irq_lost && lock_lost == 0, $sformatf("IRQ LOCK_LOST %0d, CNT_LOCK_LOST %0d after whole-second steps",
                                               irq_lost, lock_lost));
  check(dac_dec.frames.size() >= frames + 10,
        $sformatf("%0d DAC frames in 12 intervals", dac_dec.frames.size() - frames));
  check_frames_steady(frames, "whole-second steps");

  // A step of zero is taken too
  set_step(0, 0);
  taken_write(RegStepNs, 0, "zero step");
  wr(RegCmd, 32'h8);
  wait_cycles(200);

  // A sub-second step is refused and leaves the time and the lock alone
  read_time(time_before, c_before);
  check(time_before == time_model.at(c_before), "time before the refused step differs from the model");
  wr(RegStepNs, 100);
  wr_expect_err(RegCmd, 32'h8);
  expect_refusal(refusal(RegCmd, ReasonLoop), "sub-second step while locked");
  wait_cycles(300);
  read_time(time_after, c_after);
  check(time_after == time_model.at(c_after), $sformatf("time %s after a refused step, model %s", tfix_str(time_after),
                                                    tfix_str(time_model.at(c_after))));
  watch_lock(3 * interval_cycles, low_reads);
  check(low_reads == 0, "lock lost after a refused step");
  check_frames_steady(frames, "refused step");
  rd(RegCntLockLost, lock_lost);
  check(lock_lost == 0, $sformatf("CNT_LOCK_LOST %0d at the end", lock_lost));
  wr(RegStepNs, 0);
  wr(RegServoCtrl, 0);
endtask

// The timing rules of the registers with the loop on and off, a step in progress and the scheduler armed
task automatic test_loop_write_rules();
  logic [11:0] loop_regs[5] = '{RegRefInterval, RegSerLatency, RegDesLatency, RegLoopAddendNs, RegLoopAddendFrac};
  logic [31:0] new_values[5] = '{32'd500_000, 32'd9, 32'd6, 32'd2, 32'hE000_1000};
  logic [31:0] old_values[5];
  logic [31:0] value, rdata1, rdata2;
  bit err1, err2, pending;
  longint access;
  tfix_t t0;
  expect_refusal(0, "after reset");
  foreach (loop_regs[i]) rd(loop_regs[i], old_values[i]);

  // Loop on: every rate write and a sub-second step refused
  $display("[%0d] writes with LOOP_EN set", cycle);
  wr(RegServoCtrl, 1);
  foreach (loop_regs[i]) refused_write(loop_regs[i], new_values[i], ReasonLoop, "loop on");
  set_step(0, 32'h1);
  wr_expect_err(RegCmd, 32'h8);
  expect_refusal(refusal(RegCmd, ReasonLoop), "step of 2^-32 ns with the loop on");
  set_step(-5, 0);
  wr_expect_err(RegCmd, 32'h8);
  expect_refusal(refusal(RegCmd, ReasonLoop), "step of -5 ns with the loop on");
  set_step(1_000_000_007, 0);
  wr_expect_err(RegCmd, 32'h9);
  status_bit(StatusApplyPending, pending);
  check(!pending, "APPLY taken in a CMD write whose step was refused");
  expect_refusal(refusal(RegCmd, ReasonLoop), "step and APPLY with the loop on");

  // The rule reads LOOP_EN also with DAC_MANUAL set
  wr(RegServoCtrl, 3);
  refused_write(RegRefInterval, 32'd250_000, ReasonLoop, "loop on with DAC_MANUAL");

  // Other refusals and taken writes leave WRITE_REFUSAL alone
  wr_expect_err(RegId, 32'h1234);
  wr_expect_err(RegWriteRefusal, 32'h0);
  wr_expect_err(12'h3FC, 32'h0);
  expect_refusal(refusal(RegRefInterval, ReasonLoop), "after other refusals");
  taken_write(RegPpsWidth, 100, "PPS_WIDTH with the loop on");

  // Refusal decided in the setup cycle: the loop bit of the previous access counts
  apb_pair(1, RegServoCtrl, 0, 1, RegRefInterval, 32'd200_000, rdata1, rdata2, err1, err2, access);
  check(!err1 && !err2, "REF_INTERVAL write straight after LOOP_EN was cleared answered PSLVERR");
  wait_cycles(100);
  apb_pair(1, RegServoCtrl, 1, 1, RegRefInterval, 32'd100_000, rdata1, rdata2, err1, err2, access);
  check(!err1 && err2, "REF_INTERVAL write straight after LOOP_EN was set not refused");
  rd(RegRefInterval, value);
  check(value == 200_000, $sformatf("REF_INTERVAL reads %0d", value));

  // Loop off: every write taken, with the time base idle before each addend write
  $display("[%0d] writes with LOOP_EN clear", cycle);
  wr(RegServoCtrl, 0);
  expect_refusal(refusal(RegRefInterval, ReasonLoop), "loop off");
  foreach (loop_regs[i]) begin
    wait_cycles(100);
    taken_write(loop_regs[i], new_values[i], "loop off");
  end
  foreach (loop_regs[i]) begin
    wait_cycles(100);
    wr(loop_regs[i], old_values[i]);
  end
  wait_cycles(200);
  calibrate();

  // A step in progress refuses the addend, not the latencies
  $display("[%0d] writes during a step and a resynchronization", cycle);
  set_step(1_000, 0);
  apb_pair(1, RegCmd, 32'h8, 1, RegLoopAddendNs, 2, rdata1, rdata2, err1, err2, access);
  check(!err1 && err2, $sformatf("CMD.STEP then ADDEND_NS: errors %0d and %0d, expected 0 and 1", err1, err2));
  expect_refusal(refusal(RegLoopAddendNs, ReasonBusy), "ADDEND_NS during a step");
  wr_expect_err(RegLoopAddendFrac, 32'hE000_0100);
  expect_refusal(refusal(RegLoopAddendFrac, ReasonBusy), "ADDEND_FRAC during a step");
  wr_expect_err(RegCmd, 32'h8);
  expect_refusal(refusal(RegCmd, ReasonBusy), "CMD.STEP during a step");
  taken_write(RegDesLatency, 3, "DES_LATENCY during a step");
  wait_cycles(200);
  wr(RegDesLatency, old_values[2]);
  wait_cycles(100);
  rd(RegLoopAddendNs, value);
  check(value == old_values[3], $sformatf("ADDEND_NS reads %0d after refused writes", value));

  // A resynchronization counts as a step in progress
  wr(RegSerLatency, 4);
  for (int i = 0; i < 3; i++) begin
    status_bit(StatusStepBusy, pending);
    if (pending) break;
  end
  check(pending, "STEP_BUSY not set by a SER_LATENCY change");
  wr_expect_err(RegLoopAddendFrac, 32'hE000_0100);
  expect_refusal(refusal(RegLoopAddendFrac, ReasonBusy), "ADDEND_FRAC during a resynchronization");
  wait_cycles(200);
  wr(RegSerLatency, old_values[1]);
  wait_cycles(200);

  // With the loop on a step in progress adds its bit where it applies
  $display("[%0d] steps during a step with LOOP_EN set", cycle);
  set_step(0, 0);
  wr(RegServoCtrl, 1);
  apb_pair(1, RegCmd, 32'h8, 1, RegCmd, 32'h8, rdata1, rdata2, err1, err2, access);
  check(!err1 && err2, "second whole-second step back to back not refused");
  expect_refusal(refusal(RegCmd, ReasonBusy), "whole-second step during a step, loop on");
  wait_cycles(200);
  wr(RegServoCtrl, 0);
  set_step(0, 32'h100);
  apb_pair(1, RegCmd, 32'h8, 1, RegServoCtrl, 1, rdata1, rdata2, err1, err2, access);
  wr_expect_err(RegCmd, 32'h8);
  expect_refusal(refusal(RegCmd, ReasonLoop | ReasonBusy), "sub-second step during a step, loop on");
  wait_cycles(200);
  wr(RegServoCtrl, 0);
  wait_cycles(200);
  calibrate();

  // Armed: latencies and addend refused, REF_INTERVAL taken
  $display("[%0d] writes with the scheduler armed", cycle);
  wr(RegSerLatency, ser_latency);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);
  load_t0(30_000, t0);
  apb_pair(1, RegCmd, 32'h2, 1, RegDesLatency, 5, rdata1, rdata2, err1, err2, access);
  check(!err1 && err2, "DES_LATENCY write with an ARM in progress not refused");
  expect_refusal(refusal(RegDesLatency, ReasonArmed), "ARM in progress");
  wait_cycles(30);
  status_bit(StatusArmed, pending);
  check(pending, "ARM not accepted");
  refused_write(RegLoopAddendNs, 2, ReasonArmed, "armed");
  taken_write(RegRefInterval, 32'd100_000, "REF_INTERVAL while armed");
  wait_cycles(200);
  wr(RegServoCtrl, 1);
  refused_write(RegLoopAddendFrac, 32'hE000_0100, ReasonArmed | ReasonLoop, "armed, loop on");
  refused_write(RegRefInterval, 32'd50_000, ReasonLoop, "armed, loop on");
  set_step(40, 0);
  wr_expect_err(RegCmd, 32'h8);
  expect_refusal(refusal(RegCmd, ReasonLoop), "sub-second step while armed, loop on");

  // All three at once: a zero step is taken, and an addend write right after it meets every rule
  set_step(0, 0);
  apb_pair(1, RegCmd, 32'h8, 1, RegLoopAddendFrac, 32'hE000_0100, rdata1, rdata2, err1, err2, access);
  check(!err1 && err2, $sformatf("zero step then ADDEND_FRAC while armed: errors %0d and %0d", err1, err2));
  expect_refusal(refusal(RegLoopAddendFrac, ReasonArmed | ReasonLoop | ReasonBusy), "every rule at once");
  wait_cycles(200);
  wr(RegServoCtrl, 0);
  wr(RegCmd, 32'h4);
  wr(RegCtrl, 0);
  $display("[%0d] %0d WRITE_REFUSAL readings checked", cycle, refusal_checks);
endtask

// Servo states as far as the count of missing intervals needs them
typedef enum {
  RuleWait,
  RuleFirst,
  RuleSecond,
  RuleStep,
  RuleTracking,
  RuleHoldover
} rule_state_e;

typedef struct {
  int missing;
  int losses;
  int returns;
  longint first_end;
  longint first_arrival;
  longint nearest;
} rule_counts_t;

// Arrival cycle of the timestamp of an edge placed at a port position
function automatic longint edge_arrival(longint position);
  longint c = position >>> 3;
  longint q = (position + LoopGlitchMin - 1) >>> 3;
  return (c + 9 > q + 3) ? c + 9 : q + 3;
endfunction

function automatic longint closer(longint nearest, longint distance);
  if (distance < 0) distance = -distance;
  return distance < nearest ? distance : nearest;
endfunction

// Count the missing intervals, losses and returns that pulse before cycle read_cycle, by the rules of the servo
// section, from the edges placed and the interval ends recorded since the loop became active. Every edge lies
// on a boundary, in the window and under the threshold, so TRACK and LOCKED count alike. nearest is the
// distance from read_cycle to the closest pulse, which a read must keep clear of.
function automatic rule_counts_t rule_counts(longint read_cycle);
  rule_counts_t counts = '{default: 0};
  rule_state_e state = RuleWait;
  longint ends[$];
  longint arrivals[$];
  longint step_cycle = 0;
  int run = 0;
  bit used = 0;
  int e = 0;
  int a = 0;
  foreach (auto_ends[i]) if (auto_ends[i] >= loop_on_cycle - 2) ends.push_back(auto_ends[i]);
  foreach (auto_positions[i]) begin
    longint t = edge_arrival(auto_positions[i]);
    if (t >= loop_on_cycle - 2) arrivals.push_back(t);
  end
  counts.first_end = ends.size() > 0 ? ends[0] : -1;
  counts.first_arrival = arrivals.size() > 0 ? arrivals[0] : -1;
  counts.nearest = 64'h7FFF_FFFF_FFFF_FFFF;
  foreach (ends[i]) counts.nearest = closer(counts.nearest, ends[i] + 4 - read_cycle);
  foreach (arrivals[i]) counts.nearest = closer(counts.nearest, arrivals[i] + 4 - read_cycle);

  // Take interval ends and arrivals in cycle order, an interval end ahead of an arrival in its own cycle
  while (e < ends.size() || a < arrivals.size()) begin
    bit take_end = e < ends.size() && (a >= arrivals.size() || ends[e] <= arrivals[a]);
    longint x = take_end ? ends[e] : arrivals[a];
    if (x + 4 >= read_cycle) break;
    if (take_end) begin
      bit count = 0;
      e++;
      case (state)
        RuleWait: count = 1;
        RuleFirst: state = RuleSecond;
        RuleSecond: begin
          state = RuleWait;
          count = 1;
        end
        RuleStep: if (x >= step_cycle + 192) state = RuleTracking;
        RuleTracking: count = !used;
        default: ;
      endcase
      used = 0;
      if (count) begin
        counts.missing++;
        run++;
        if (run >= LoopLossCount) begin
          state = RuleHoldover;
          counts.losses++;
        end
      end
    end else begin
      a++;
      case (state)
        RuleWait, RuleFirst: begin
          run = 0;
          state = RuleFirst;
        end
        RuleSecond: begin
          run = 0;
          state = RuleStep;
          step_cycle = x + 4;
        end
        RuleTracking: begin
          if (!used) run = 0;
          used = 1;
        end
        RuleHoldover: begin
          counts.returns++;
          run = 0;
          state = RuleFirst;
        end
        default: ;
      endcase
    end
  end
  return counts;
endfunction

// Read CNT_MISSING and compare it with the count by rule at the read
task automatic check_missing_by_rule(string what, output rule_counts_t counts);
  logic [31:0] value;
  bit err;
  longint access;
  apb(0, RegCntMissing, '0, value, err, access);
  check(!err, "CNT_MISSING read answered PSLVERR");
  counts = rule_counts(access);
  $display("[%0d] %s: CNT_MISSING %0d, %0d by rule with %0d losses and %0d returns", cycle, what, value,
           counts.missing, counts.losses, counts.returns);
  check(counts.nearest > 16, $sformatf("%s: a servo event %0d cycles from the read leaves the count undecided", what,
                                       counts.nearest));
  check(value == counts.missing, $sformatf("%s: CNT_MISSING %0d, expected %0d by rule", what, value, counts.missing));
endtask

// Reference lost, back for one edge and lost again before the pair: the second loss counts as the first
task automatic test_loop_ref_loss_twice();
  longint interval_ns = 10_000;
  longint interval_cycles = 5_000;
  tfix_t interval = tfix_t'(interval_ns) <<< 32;
  tfix_t now;
  longint c_now, k;
  bit locked, irq_loss, irq_return, holdover, ref_lost;
  logic [31:0] count;
  rule_counts_t start_counts, loss_counts;
  set_whole_addend();
  start_loop(interval_ns);
  wait_locked(interval_ns, 40, locked);
  if (!locked) return;
  wait_cycles(3 * interval_cycles);
  calibrate();
  clear_irq();

  // Missing intervals of the start, before any boundary is left out
  check_missing_by_rule("after lock", start_counts);
  $display("[%0d] loop on in cycle %0d, first interval end in cycle %0d, first timestamp in cycle %0d", cycle,
           loop_on_cycle, start_counts.first_end, start_counts.first_arrival);
  foreach (auto_ends[i])
    check(auto_ends[i] > loop_on_cycle + 6 || auto_ends[i] < loop_on_cycle - 10,
          $sformatf("interval end in cycle %0d, too close to the loop start to count by rule", auto_ends[i]));
  check(start_counts.first_arrival - loop_on_cycle > 8, "timestamp too close to the loop start to count by rule");

  // Leave out three boundaries, keep one, leave out four
  read_time(now, c_now);
  k = longint'(now / interval) + 3;
  for (int i = 0; i < 3; i++) auto_skip[k + i] = 1;
  for (int i = 4; i < 8; i++) auto_skip[k + i] = 1;
  $display("[%0d] boundaries %0d to %0d left out, %0d kept, %0d to %0d left out", cycle, k, k + 2, k + 3, k + 4,
           k + 7);

  // First loss, checked three quarters of an interval after boundary k + 2
  wait_until_time((tfix_t'(k + 2) * interval + interval * 3 / 4));
  rd(RegCntRefLoss, count);
  irq_bit(IrqRefLoss, irq_loss);
  status_bit(StatusRefLost, ref_lost);
  status_bit(StatusHoldover, holdover);
  check(count == 1 && irq_loss && ref_lost && holdover,
        $sformatf("first loss: CNT_REF_LOSS %0d, IRQ REF_LOSS %0d, REF_LOST %0d, HOLDOVER %0d", count, irq_loss,
                  ref_lost, holdover));
  clear_irq();

  // Return at boundary k + 3, then the second loss at the end of the interval of boundary k + 6
  wait_until_time((tfix_t'(k + 3) * interval + interval / 4));
  irq_bit(IrqRefReturn, irq_return);
  status_bit(StatusRefLost, ref_lost);
  check(irq_return && !ref_lost, $sformatf("return: IRQ REF_RETURN %0d, REF_LOST %0d", irq_return, ref_lost));
  wait_until_time((tfix_t'(k + 6) * interval + interval / 4));
  irq_bit(IrqRefLoss, irq_loss);
  check(!irq_loss, "IRQ REF_LOSS set again before the second loss");
  wait_until_time((tfix_t'(k + 7) * interval));
  rd(RegCntRefLoss, count);
  irq_bit(IrqRefLoss, irq_loss);
  status_bit(StatusRefLost, ref_lost);
  status_bit(StatusHoldover, holdover);
  check(count == 2 && irq_loss && ref_lost && holdover,
        $sformatf("second loss: CNT_REF_LOSS %0d, IRQ REF_LOSS %0d, REF_LOST %0d, HOLDOVER %0d", count,
                  irq_loss, ref_lost, holdover));
  // Three intervals before each loss: those of k to k + 2 in LOCKED, of k + 4 in ACQ_SECOND and of k + 5 and
  // k + 6 in ACQ_WAIT
  check_missing_by_rule("second loss", loss_counts);
  check(loss_counts.missing - start_counts.missing == 2 * LoopLossCount && loss_counts.losses == 2 &&
        loss_counts.returns == 1,
        $sformatf("rule gives %0d missing intervals, %0d losses and %0d returns for the drops, expected %0d, 2 and 1",
                  loss_counts.missing - start_counts.missing, loss_counts.losses, loss_counts.returns,
                  2 * LoopLossCount));

  // Relock on the returned reference
  wait_locked(interval_ns, 40, locked);
  rd(RegCntRefReturn, count);
  check(count == 2, $sformatf("CNT_REF_RETURN %0d, expected 2", count));
  rd(RegCntLockGained, count);
  check(count == 2, $sformatf("CNT_LOCK_GAINED %0d, expected 2", count));
  rd(RegCntRefLoss, count);
  check(count == 2, $sformatf("CNT_REF_LOSS %0d after the relock", count));
  wr(RegServoCtrl, 0);
endtask

// A forward step right after an ARM brings the new run's first launch, which has no spacing check, in front of
// the last window of the old run, so the capture refuses it. The same ARM without the step is accepted.
task automatic test_win_overlap_step();
  tfix_t t0;
  tfix_t period = tfix_t'(10_000) <<< 32;
  int offset_samples = 10_400;
  logic [31:0] count;
  bit irq_overlap;
  wr(RegSerLatency, ser_latency);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegWinOffset, offset_samples);
  wr(RegCtrl, 1);
  wr(RegCntWinOverlap, 0);
  for (int run = 0; run < 2; run++) begin
    longint l, h;
    int launches_before;
    int headers_before;
    bit first_traced, second_traced;
    longint last_launch;
    arm_after(30_000, t0);
    wait_launches(launch_dec.rise_cycle.size() + 3, 200_000);

    // Disarm right after a launch, while its window is still ahead
    last_launch = launch_dec.rise_cycle[launch_dec.rise_cycle.size() - 1];
    while (launch_dec.rise_cycle[launch_dec.rise_cycle.size() - 1] == last_launch) @(posedge clk);
    wr(RegCmd, 32'h4);
    clear_irq();
    launches_before = launch_dec.rise_cycle.size();
    headers_before = header_index.size();
    arm_after(30_000, t0);
    if (run == 1) begin
      // The first launch of the new run then comes about 2 us after the step
      do_step(27_000, l, h);
    end
    wait_launches(launches_before + 3, 200_000);
    wait_cycles(20_000);
    rd(RegCntWinOverlap, count);
    irq_bit(IrqWinOverlap, irq_overlap);
    $display("[%0d] %s: first launch of the new run %0d cycles after the last of the old, CNT_WIN_OVERLAP %0d",
             cycle, run == 1 ? "with a step" : "without a step",
             launch_dec.rise_cycle[launches_before] - launch_dec.rise_cycle[launches_before - 1], count);
    first_traced = 0;
    second_traced = 0;
    for (int i = headers_before; i < header_index.size(); i++) begin
      if (header_index[i] == 0) first_traced = 1;
      if (header_index[i] == 1) second_traced = 1;
    end
    check(second_traced, "no trace of the new run's second launch");
    if (run == 0) begin
      check(count == 0 && !irq_overlap && first_traced,
            $sformatf("without a step: CNT_WIN_OVERLAP %0d, IRQ %0d, first launch traced %0d", count, irq_overlap,
                      first_traced));
    end else begin
      check(count == 1 && irq_overlap && !first_traced,
            $sformatf("with a step: CNT_WIN_OVERLAP %0d, IRQ %0d, first launch traced %0d, expected 1, 1 and 0",
                      count, irq_overlap, first_traced));
    end
    wr(RegCmd, 32'h4);
    wait_cycles(20_000);
  end
  wr(RegCtrl, 0);
endtask

// Time expected after one addend change in the increment of cycle change, and one step in cycle effect
typedef struct {
  longint base_cycle;
  tfix_t base_time;
  tfix_t old_addend;
  longint change;
  tfix_t new_addend;
  longint effect;
  tfix_t delta;
} race_plan_t;

function automatic tfix_t race_time(race_plan_t plan, longint c);
  tfix_t value;
  if (c <= plan.change) begin
    value = plan.base_time + tfix_t'(c - plan.base_cycle) * plan.old_addend;
  end else begin
    value = plan.base_time + tfix_t'(plan.change - plan.base_cycle) * plan.old_addend
            + tfix_t'(c - plan.change) * plan.new_addend;
  end
  if (plan.effect >= 0 && c >= plan.effect) value += plan.delta;
  return value;
endfunction

// Compare the recorded time with the plan in every cycle, and check that it never moves back
function automatic void check_race_trace(race_plan_t plan, longint first, longint last, string what);
  int bad = 0;
  int back = 0;
  for (longint c = first; c <= last; c++) begin
    if (!time_trace.exists(c)) begin
      check(0, $sformatf("%s: time not recorded in cycle %0d", what, c));
      return;
    end
    if (time_trace[c] != race_time(plan, c)) begin
      if (bad < 4) begin
        check(0, $sformatf("%s: time %s in cycle %0d, expected %s", what, tfix_str(time_trace[c]), c,
                           tfix_str(race_time(plan, c))));
      end
      bad++;
    end
    if (c > first && time_trace[c] < time_trace[c-1]) begin
      if (back < 4) begin
        check(0, $sformatf("%s: time moved back from %s to %s in cycle %0d", what,
                           tfix_str(time_trace[c-1]), tfix_str(time_trace[c]), c));
      end
      back++;
    end
  end
  if (bad > 4) check(0, $sformatf("%s: %0d more cycles differ", what, bad - 4));
  if (back > 4) check(0, $sformatf("%s: %0d more backward moves", what, back - 4));
  $display("[%0d] %s: time checked in cycles %0d to %0d, %0d differ, %0d backward", cycle, what, first,
           last, bad, back);
endfunction

// Read the TIME registers and compare them with the plan
task automatic check_race_read(race_plan_t plan, string what);
  tfix_t value;
  longint setup;
  read_time(value, setup);
  check(value == race_time(plan, setup),
        $sformatf("%s: TIME reads %s in cycle %0d, expected %s", what, tfix_str(value), setup,
                  tfix_str(race_time(plan, setup))));
endtask

// Read STATUS.STEP_BUSY set up in cycles effect - 1 and effect + 1
task automatic check_busy_end(longint effect, string what);
  logic [31:0] rdata1, rdata2;
  bit err1, err2;
  longint access;
  wait_until(effect - 2);
  apb_pair(0, RegStatus, '0, 0, RegStatus, '0, rdata1, rdata2, err1, err2, access);
  check(access == effect, $sformatf("%s: STATUS pair set up in cycle %0d, expected %0d", what, access - 1,
                                    effect - 1));
  check(rdata1[StatusStepBusy] && !rdata2[StatusStepBusy],
        $sformatf("%s: STEP_BUSY read %0d in cycle %0d and %0d in cycle %0d, expected 1 and 0", what,
                  rdata1[StatusStepBusy], effect - 1, rdata2[StatusStepBusy], effect + 1));
endtask

// ADDEND writes that meet the start of a sequence: the sequence starts again on the new addend
task automatic test_addend_step_race();
  localparam tfix_t FracAddend = tfix_t'(64'h1_F000_0000);
  localparam tfix_t NsAddend = tfix_t'(64'h2_F000_0000);
  race_plan_t plan;
  logic [31:0] rdata1, rdata2;
  bit err1, err2;
  longint r_cycle, access, effect;
  trace_time = 1;

  // Reset the block and find cycle R
  rst_n = 0;
  wait_cycles(5);
  @(negedge clk);
  rst_n = 1;
  r_cycle = cycle + 2;

  // Set up an ADDEND_FRAC write in R + 3, the cycle in which the reset resynchronization starts
  wait_until(r_cycle + 2);
  apb(1, RegLoopAddendFrac, 32'hF000_0000, rdata1, err1, access);
  check(access == r_cycle + 4, $sformatf("ADDEND_FRAC access in cycle R + %0d, expected R + 4",
                                         access - r_cycle));
  check(!err1, "ADDEND_FRAC write set up in R + 3 answered PSLVERR");
  $display("[%0d] ADDEND_FRAC write set up in cycle R + 3 taken", cycle);

  // The write reaches tb_regs_i in R + 5, which restarts the resynchronization in R + 8, the first
  // cycle with the same addend in it and the three before, so J is R + 72
  plan.base_cycle = r_cycle + 3;
  plan.base_time = 0;
  plan.old_addend = Addend;
  plan.change = access + 4;
  plan.new_addend = FracAddend;
  plan.effect = -1;
  plan.delta = 0;
  check_race_read(plan, "during the reset resynchronization");
  effect = r_cycle + 8 + StepCycles;
  check_busy_end(effect, "reset resynchronization");
  check_race_read(plan, "after the reset resynchronization");
  rd(RegLoopAddendFrac, rdata1);
  check(rdata1 == 32'hF000_0000, $sformatf("ADDEND_FRAC reads 0x%08h", rdata1));
  rd(RegWriteRefusal, rdata1);
  check(rdata1 == 0, $sformatf("WRITE_REFUSAL 0x%08h after a taken write", rdata1));
  wait_until(r_cycle + 300);
  for (longint c = r_cycle; c <= r_cycle + 3; c++) begin
    check(time_trace.exists(c) && time_trace[c] == 0, $sformatf("time not 0 in cycle R + %0d", c - r_cycle));
  end
  check_race_trace(plan, r_cycle + 3, r_cycle + 290, "ADDEND write at the reset resynchronization");

  // Write ADDEND_NS and CMD.STEP back to back. The step is taken two cycles before the new addend
  // reaches the counter, so it restarts in a + 5 and lands in a + 69.
  set_step(25, 32'h8000_0000);
  wait_cycles(20);
  read_time(plan.base_time, plan.base_cycle);
  plan.old_addend = FracAddend;
  plan.new_addend = NsAddend;
  plan.delta = step_amount(25, 32'h8000_0000);
  apb_pair(1, RegLoopAddendNs, 32'h2, 1, RegCmd, 32'h8, rdata1, rdata2, err1, err2, access);
  check(!err1, "ADDEND_NS write answered PSLVERR");
  check(!err2, "CMD.STEP straight after an ADDEND_NS write answered PSLVERR");
  plan.change = access + 4;
  plan.effect = access + 5 + StepCycles;
  $display("[%0d] ADDEND_NS access in cycle %0d, CMD.STEP behind it, step expected in cycle %0d", cycle,
           access, plan.effect);
  check_race_read(plan, "during the step");
  check_busy_end(plan.effect, "step behind an ADDEND write");
  check_race_read(plan, "after the step");
  wait_until(plan.effect + 200);
  check_race_trace(plan, plan.base_cycle, plan.effect + 190, "CMD.STEP behind an ADDEND write");
  trace_time = 0;
  time_trace.delete();
endtask

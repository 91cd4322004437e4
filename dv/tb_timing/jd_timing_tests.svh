// Timing and control tests

// Wait until the launch decoder has seen a number of edges
task automatic wait_launches(int count, longint limit);
  longint start = cycle;
  while (launch_dec.rise_cycle.size() < count && cycle - start < limit) @(posedge clk);
  check(launch_dec.rise_cycle.size() >= count,
        $sformatf("saw %0d launches, expected %0d", launch_dec.rise_cycle.size(), count));
endtask

// Command a time step and track it in the model
task automatic do_step(longint delta_ns, output longint bracket_lo, output longint bracket_hi,
                       input logic [31:0] delta_frac = 0);
  tfix_t prior, value, delta;
  longint c_before, c_read, c_last;
  logic [63:0] sec_part;
  longint ns_part;
  delta = (tfix_t'(delta_ns) <<< 32) + tfix_t'(delta_frac);
  read_time(prior, c_before);
  check(prior == time_model.at(c_before),
        $sformatf("time %s before the step, model %s", tfix_str(prior),
                  tfix_str(time_model.at(c_before))));
  sec_part = 64'(delta_ns / 64'sd1_000_000_000);
  ns_part = delta_ns % 64'sd1_000_000_000;
  wr(RegStepSecLo, sec_part[31:0]);
  wr(RegStepSecHi, {16'h0, sec_part[47:32]});
  wr(RegStepNs, 32'(ns_part) & 32'h7FFF_FFFF);
  wr(RegStepFrac, delta_frac);
  wr(RegCmd, 32'h8);

  // Poll the time until the step shows
  c_last = cycle;
  bracket_lo = -1;
  bracket_hi = -1;
  for (int poll = 0; poll < 100; poll++) begin
    read_time(value, c_read);
    if (value != time_model.at(c_read)) begin
      check(value == time_model.at(c_read) + delta,
            $sformatf("step of %0d ns gave %s, expected %s", delta_ns, tfix_str(value),
                      tfix_str(time_model.at(c_read) + delta)));
      bracket_lo = c_last;
      bracket_hi = c_read;
      time_model.add_segment(c_read, c_read, value);
      break;
    end
    c_last = c_read;
  end
  check(bracket_hi >= 0, $sformatf("step of %0d ns never showed", delta_ns));
  $display("[%0d] step of %0d ns took effect between cycles %0d and %0d", cycle, delta_ns,
           bracket_lo, bracket_hi);
endtask

// Launch grid at three periods, one of them a multiple of the 3.75 ns bin time
task automatic test_launch_grid();
  tfix_t periods[3];
  int gates[3] = '{43, 200, 854};
  periods[0] = tfix_t'(10_000) <<< 32;
  periods[1] = (tfix_t'(10_001) <<< 32) + tfix_t'(32'h4000_0000);
  periods[2] = (tfix_t'(10_000) <<< 32) + tfix_t'(32'h1F9A_D6E0);
  wr(RegSerLatency, ser_latency);
  for (int p = 0; p < 3; p++) begin
    tfix_t t0;
    int indices[$];
    logic [31:0] value;
    $display("[%0d] launch grid with period %s, gate %0d bins", cycle, tfix_str(periods[p]),
             gates[p]);
    set_config(periods[p] >>> 32, 32'(periods[p]), 32, gates[p], 32'h0010_0000);
    wr(RegCtrl, 1);
    launch_dec.clear();
    arm_after(30_000, t0);
    wait_launches(12, 200_000);
    check_launch_grid(t0, periods[p], 0, gates[p], indices);
    for (int e = 0; e < indices.size(); e++) begin
      check(indices[e] == e, $sformatf("launch %0d on grid index %0d", e, indices[e]));
    end
    rd(RegPulseIndexLo, value);
    check(value >= 11, $sformatf("PULSE_INDEX_LO %0d after 12 launches", value));
    check(zero_records > 0, "no record written while the input was zero");
    wr(RegCmd, 32'h4);
    wr(RegCtrl, 0);
    wait_cycles(20_000);
  end
endtask

// A period applied while armed sets the interval after its first pulse
task automatic test_period_change();
  tfix_t t0;
  tfix_t p_old = tfix_t'(20_000) <<< 32;
  tfix_t p_new = tfix_t'(10_000) <<< 32;
  longint apply_cycle;
  logic [31:0] rdata;
  bit err;
  int capture;
  tfix_t grid;
  bit applied;
  wr(RegSerLatency, ser_latency);
  set_config(20_000, 0, 64, 100, 32'h0010_0000);
  wr(RegCtrl, 1);
  arm_after(30_000, t0);
  wait_launches(3, 200_000);
  wait_cycles(3000);

  // Apply the shorter period in the middle of an interval
  wr(RegPeriodNs, 10_000);
  apb(1, RegCmd, 32'h1, rdata, err, apply_cycle);
  check(!err, "APPLY answered PSLVERR");
  wait_launches(9, 400_000);

  capture = -1;
  for (int e = 0; e < launch_dec.rise_cycle.size(); e++) begin
    if (capture < 0 && launch_dec.rise_cycle[e] > apply_cycle) capture = e;
  end
  $display("[%0d] APPLY at cycle %0d captured by launch %0d", cycle, apply_cycle, capture);
  grid = t0;
  for (int e = 0; e < launch_dec.rise_cycle.size(); e++) begin
    tfix_t pin = pin_time(launch_dec.rise_cycle[e], launch_dec.rise_bin[e], ser_latency);
    tfix_t early = grid - pin;
    check(early >= 0 && early < time_model.bin() + 1,
          $sformatf("launch %0d at %s, grid %s", e, tfix_str(pin), tfix_str(grid)));
    grid = grid + ((capture >= 0 && e > capture) ? p_new : p_old);
  end
  irq_bit(IrqApplied, applied);
  check(applied, "IRQ APPLIED not set after the period change");
  wr(RegCtrl, 0);
endtask

// Forward and backward steps while armed
task automatic test_launch_steps();
  tfix_t t0;
  tfix_t period = tfix_t'(10_000) <<< 32;
  longint min_spacing = longint'((tfix_t'(8) * period) / Addend);
  longint lo[$], hi[$];
  longint step_ns[5] = '{6_000, 25_000, -5_000, 300_000_000, -3_000};
  logic [31:0] skipped, launched, status;
  int indices[$];
  int first_k;
  bit disarm_irq;
  wr(RegSerLatency, ser_latency);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);
  wr(RegCntLaunchSkipped, 0);
  arm_after(30_000, t0);
  wait_launches(3, 200_000);
  for (int s = 0; s < 5; s++) begin
    longint l, h;
    int prior = launch_dec.rise_cycle.size();
    wait_cycles(1000 + $urandom_range(0, 3000));
    do_step(step_ns[s], l, h);
    lo.push_back(l);
    hi.push_back(h);
    wait_launches(prior + 3, 400_000);
  end

  // Every launch on the grid, spacing kept, skips counted
  for (int e = 0; e < launch_dec.rise_cycle.size(); e++) begin
    tfix_t pin = pin_time(launch_dec.rise_cycle[e], launch_dec.rise_bin[e], ser_latency);
    tfix_t offset = pin - t0;
    longint k = longint'((offset + period - 1) / period);
    tfix_t early = t0 + tfix_t'(k) * period - pin;
    bit ambiguous = 0;
    for (int s = 0; s < lo.size(); s++) begin
      if (launch_dec.rise_cycle[e] > lo[s] && launch_dec.rise_cycle[e] <= hi[s]) ambiguous = 1;
    end
    if (ambiguous) begin
      $display("launch %0d falls in a step bracket, not measured", e);
      indices.push_back(-1);
      continue;
    end
    check(early >= 0 && early < time_model.bin() + 1,
          $sformatf("launch %0d at %s is %s prior grid point %0d", e, tfix_str(pin),
                    tfix_str(early), k));
    indices.push_back(int'(k));
    if (e > 0) begin
      longint spacing = 8 * (launch_dec.rise_cycle[e] - launch_dec.rise_cycle[e-1])
          + launch_dec.rise_bin[e] - launch_dec.rise_bin[e-1];
      check(spacing >= min_spacing, $sformatf("launch %0d only %0d bins after the previous one",
                                              e, spacing));
    end
  end
  for (int e = 1; e < indices.size(); e++) begin
    if (indices[e] >= 0 && indices[e-1] >= 0) begin
      check(indices[e] > indices[e-1], $sformatf("grid index went from %0d to %0d", indices[e-1],
                                                 indices[e]));
    end
  end
  first_k = indices[0];
  rd(RegCntLaunchSkipped, skipped);
  rd(RegCntLaunched, launched);
  $display("[%0d] %0d launches, grid %0d to %0d, %0d skipped", cycle, launched, first_k,
           indices[indices.size()-1], skipped);
  if (indices[indices.size()-1] >= 0) begin
    check(longint'(skipped) == longint'(indices[indices.size()-1] - first_k + 1)
          - longint'(launch_dec.rise_cycle.size()),
          $sformatf("CNT_LAUNCH_SKIPPED %0d does not match the grid gaps", skipped));
  end

  // Step beyond the range disarms
  clear_irq();
  begin
    longint l, h;
    int prior;
    do_step(64'sd2_000_000_000, l, h);
    wait_cycles(100);
    prior = launch_dec.rise_cycle.size();
    irq_bit(IrqStepDisarm, disarm_irq);
    check(disarm_irq, "IRQ STEP_DISARM not set after a 2 s step");
    rd(RegStatus, status);
    check(!status[2], "still armed after a 2 s step");
    wait_cycles(30_000);
    check(launch_dec.rise_cycle.size() == prior, "launch after the disarming step");
  end
  wr(RegCtrl, 0);
endtask

// A forward step of exactly one bin at a period of whole bins skips one grid point
task automatic test_launch_subbin_step();
  tfix_t t0;
  tfix_t period = (tfix_t'(10_001) <<< 32) + tfix_t'(32'h4000_0000);
  longint min_spacing = longint'((tfix_t'(8) * period) / Addend);
  int indices[$];
  logic [31:0] skipped;
  wr(RegSerLatency, ser_latency);
  set_config(10_001, 32'h4000_0000, 32, 43, 32'h0010_0000);
  wr(RegCtrl, 1);
  wr(RegCntLaunchSkipped, 0);
  arm_after(30_000, t0);
  wait_launches(3, 200_000);
  wait_cycles(2000);
  begin
    longint l, h;
    do_step(0, l, h, 32'h3C00_0000);
  end
  wait_launches(6, 200_000);
  for (int e = 0; e < launch_dec.rise_cycle.size(); e++) begin
    tfix_t pin = pin_time(launch_dec.rise_cycle[e], launch_dec.rise_bin[e], ser_latency);
    longint k = longint'((pin - t0 + period - 1) / period);
    tfix_t early = t0 + tfix_t'(k) * period - pin;
    check(early >= 0 && early < time_model.bin() + 1,
          $sformatf("launch %0d at %s, %s before grid %0d", e, tfix_str(pin), tfix_str(early), k));
    if (e > 0) begin
      longint spacing = 8 * (launch_dec.rise_cycle[e] - launch_dec.rise_cycle[e-1])
          + launch_dec.rise_bin[e] - launch_dec.rise_bin[e-1];
      check(spacing >= min_spacing, $sformatf("launch %0d only %0d bins after the previous one",
                                              e, spacing));
    end
    indices.push_back(int'(k));
  end
  check(indices.size() >= 4 && indices[3] == 4,
        $sformatf("after a one-bin step the fourth launch is grid point %0d, expected 4",
                  indices.size() >= 4 ? indices[3] : -1));
  rd(RegCntLaunchSkipped, skipped);
  check(skipped == 1, $sformatf("CNT_LAUNCH_SKIPPED %0d, expected 1", skipped));
  wr(RegCtrl, 0);
endtask

// A 1 ns forward step with back-to-back full windows skips the early grid point
task automatic test_launch_fullwindow();
  tfix_t t0;
  tfix_t period = tfix_t'(491_524) <<< 32;
  longint min_spacing = longint'((tfix_t'(8) * period) / Addend);
  int indices[$];
  logic [31:0] skipped;
  watchdog_cycles = 2_500_000;
  wr(RegSerLatency, ser_latency);
  set_config(491_524, 0, 131_072, 43, 32'h0100_0000);
  wr(RegCtrl, 1);
  wr(RegCntLaunchSkipped, 0);
  arm_after(20_000, t0);
  wait_launches(1, 100_000);
  wait_cycles(100_000);
  begin
    longint l, h;
    do_step(1, l, h);
  end
  wait_launches(2, 800_000);
  for (int e = 0; e < launch_dec.rise_cycle.size(); e++) begin
    tfix_t pin = pin_time(launch_dec.rise_cycle[e], launch_dec.rise_bin[e], ser_latency);
    longint k = longint'((pin - t0 + period - 1) / period);
    tfix_t early = t0 + tfix_t'(k) * period - pin;
    check(early >= 0 && early < time_model.bin() + 1,
          $sformatf("launch %0d at %s, %s prior grid %0d", e, tfix_str(pin), tfix_str(early), k));
    indices.push_back(int'(k));
  end
  check(indices.size() >= 2 && indices[1] == 2,
        $sformatf("after a 1 ns step the second launch is grid point %0d, expected 2",
                  indices.size() >= 2 ? indices[1] : -1));
  if (launch_dec.rise_cycle.size() >= 2) begin
    longint spacing = 8 * (launch_dec.rise_cycle[1] - launch_dec.rise_cycle[0])
        + launch_dec.rise_bin[1] - launch_dec.rise_bin[0];
    check(spacing >= min_spacing, $sformatf("spacing %0d bins below %0d", spacing, min_spacing));
  end
  rd(RegCntLaunchSkipped, skipped);
  check(skipped == 1, $sformatf("CNT_LAUNCH_SKIPPED %0d, expected 1", skipped));
  wr(RegCtrl, 0);
endtask

// Arm checks and captures its set, after a disable and straight after reset
task automatic test_arm_newset();
  tfix_t t0;
  int indices[$];
  logic [31:0] status;
  longint start;
  wr(RegSerLatency, ser_latency);

  // Run set A
  set_config(20_000, 0, 256, 80, 32'h0010_0000);
  wr(RegCtrl, 1);
  arm_after(30_000, t0);
  wait_launches(3, 200_000);
  wr(RegCtrl, 0);
  start = cycle;
  do begin
    wait_cycles(200);
    rd(RegStatus, status);
  end while (!status[0] && cycle - start < 200_000);
  check(status[0], "IDLE not reached after clearing ENABLE");

  // Apply set B while disabled, then enable and arm
  $display("[%0d] set B after disable", cycle);
  set_config(15_000, 0, 512, 80, 32'h0020_0000);
  wr(RegCmd, 32'h1);
  wr(RegCtrl, 1);
  mem.clear_range();
  launch_dec.clear();
  arm_after(30_000, t0);
  wait_launches(4, 200_000);
  check_launch_grid(t0, tfix_t'(15_000) <<< 32, 0, 80, indices);
  check(indices.size() >= 2 && indices[0] == 0 && indices[1] == 1,
        "set B: launch 1 is not at t0 + P_B");
  check(mem.lowest_addr >= 40'h0020_0000 && mem.highest_addr < 40'h0020_0000 + 16 * 512,
        $sformatf("set B: memory access from 0x%0h to 0x%0h outside its state area",
                  mem.lowest_addr, mem.highest_addr));
  wr(RegCtrl, 0);
  wait_cycles(20_000);

  // Straight after reset
  $display("[%0d] set C straight after reset", cycle);
  reset_block();
  wr(RegSerLatency, ser_latency);
  set_config(12_000, 0, 128, 50, 32'h0030_0000);
  wr(RegCtrl, 1);
  mem.clear_range();
  arm_after(30_000, t0);
  wait_launches(4, 200_000);
  check_launch_grid(t0, tfix_t'(12_000) <<< 32, 0, 50, indices);
  check(indices.size() >= 2 && indices[1] == 1, "set C: launch 1 is not at t0 + P_C");
  check(mem.lowest_addr >= 40'h0030_0000 && mem.highest_addr < 40'h0030_0000 + 16 * 128,
        $sformatf("set C: memory access from 0x%0h to 0x%0h outside its state area",
                  mem.lowest_addr, mem.highest_addr));
  wr(RegCtrl, 0);
endtask

// One APPLY rejection case
typedef struct {
  logic [11:0] addr;
  logic [31:0] bad;
  logic [31:0] good;
  int reason;
  string name;
} case_t;

// Every APPLY rejection check, then a good set and framed traces
task automatic test_apply_checks();
  tfix_t t0;
  logic [31:0] apply_status;
  logic [31:0] rdata;
  bit rejected, applied, refused;
  case_t cases[$];
  cases.push_back('{RegPeriodNs, 9_999, 20_000, 0, "period below 10 us"});
  cases.push_back('{RegRoundTripNs, 25_000, 0, 0, "period below the round trip"});
  cases.push_back('{RegWinLength, 100, 256, 1, "length not a multiple of 32"});
  cases.push_back('{RegWinOffset, 20_400, 0, 1, "window past the period"});
  cases.push_back('{RegTraceCount, 0, 256, 2, "trace count 0"});
  cases.push_back('{RegTraceStride, 0, 1, 2, "trace stride 0"});
  cases.push_back('{RegTraceStart, 250, 0, 2, "selection past the window"});
  cases.push_back('{RegGauge, 0, 1, 3, "gauge 0"});
  cases.push_back('{RegGauge, 257, 1, 3, "gauge 257"});
  cases.push_back('{RegFilter, 32'h3, 32'h0, 3, "HP_K 3"});
  cases.push_back('{RegFilter, 32'h300, 32'h0, 3, "OUT_MODE 3"});
  cases.push_back('{RegFilter, 32'h5000, 32'h0, 3, "AVG_LOG2 5"});
  cases.push_back('{RegGateBins, 42, 80, 3, "gate 42 bins"});
  cases.push_back('{RegGateBins, 855, 80, 3, "gate 855 bins"});

  wr(RegSerLatency, ser_latency);
  set_config(20_000, 0, 256, 80, 32'h0010_0000);
  wr(RegCtrl, 1);
  arm_after(30_000, t0);
  wait_launches(2, 200_000);

  // Arm while armed is refused
  clear_irq();
  wr_expect_err(RegCmd, 32'h2);
  wait_cycles(20);
  irq_bit(IrqArmRefused, refused);
  check(refused, "ARM while armed did not raise ARM_REFUSED");

  foreach (cases[i]) begin
    int seen;
    clear_irq();
    if (cases[i].name == "selection past the window") wr(RegTraceCount, 7);
    wr(cases[i].addr, cases[i].bad);
    wr(RegCmd, 32'h1);
    wr_expect_err(RegGauge, 2);
    seen = launch_dec.rise_cycle.size();
    wait_launches(seen + 1, 100_000);
    wait_cycles(100);
    irq_bit(IrqRejected, rejected);
    irq_bit(IrqApplied, applied);
    rd(RegApplyStatus, apply_status);
    check(rejected && !applied && apply_status[1] && apply_status[4 + cases[i].reason],
          $sformatf("%s: rejected %0d applied %0d APPLY_STATUS 0x%08h", cases[i].name, rejected,
                    applied, apply_status));
    wr(cases[i].addr, cases[i].good);
    if (cases[i].name == "selection past the window") wr(RegTraceCount, 256);
  end

  // A good set is applied and the traces keep their framing
  clear_irq();
  wr(RegGauge, 4);
  wr(RegCmd, 32'h1);
  begin
    int seen = launch_dec.rise_cycle.size();
    wait_launches(seen + 3, 200_000);
  end
  irq_bit(IrqApplied, applied);
  check(applied, "good set not applied");
  check(frames_seen > 4, $sformatf("only %0d trace frames seen", frames_seen));
  foreach (frame_lengths[f]) begin
    check(frame_lengths[f] == 3 + 256 / 8 + 1,
          $sformatf("frame %0d has %0d beats, expected %0d", f, frame_lengths[f], 3 + 256 / 8 + 1));
  end
  check(bad_magic == 0, $sformatf("%0d frames without the header magic", bad_magic));
  wr(RegCtrl, 0);
endtask

// Output PPS placement, rollover and steps across the seconds boundary
task automatic test_pps_time();
  tfix_t interval = tfix_t'(100_000) <<< 32;
  tfix_t now;
  longint c_now, l, h;
  longint lo[$], hi[$];
  logic [31:0] sec_lo;
  ser_latency = 6;
  wr(RegSerLatency, ser_latency);
  wr(RegRefInterval, 100_000);
  wr(RegPpsWidth, 50);
  wait_cycles(200);
  calibrate();
  wait_cycles(300_000);

  // Step close to the seconds boundary, then across it forward and back
  read_time(now, c_now);
  do_step(1_000_000_000 - 40_000 - longint'(now >>> 32), l, h);
  lo.push_back(l);
  hi.push_back(h);
  wait_cycles(10_000);
  do_step(40_000, l, h);
  lo.push_back(l);
  hi.push_back(h);
  rd(RegTimeSecLo, sec_lo);
  check(sec_lo == 1, $sformatf("seconds %0d after the forward step across the boundary", sec_lo));
  wait_cycles(2_000);
  do_step(-30_000, l, h);
  lo.push_back(l);
  hi.push_back(h);
  rd(RegTimeSecLo, sec_lo);
  check(sec_lo == 0, $sformatf("seconds %0d after the backward step across the boundary", sec_lo));
  wait_cycles(30_000);
  rd(RegTimeSecLo, sec_lo);
  check(sec_lo == 1, $sformatf("seconds %0d after the rollover", sec_lo));

  // Every edge within one bin prior its boundary, width kept
  check(pps_dec.rise_cycle.size() >= 4, $sformatf("only %0d PPS edges", pps_dec.rise_cycle.size()));
  for (int e = 0; e < pps_dec.rise_cycle.size(); e++) begin
    tfix_t pin = pin_time(pps_dec.rise_cycle[e], pps_dec.rise_bin[e], ser_latency);
    tfix_t boundary = ((pin + interval - 1) / interval) * interval;
    tfix_t early = boundary - pin;
    bit ambiguous = 0;
    foreach (lo[s]) if (pps_dec.rise_cycle[e] > lo[s] && pps_dec.rise_cycle[e] <= hi[s]) ambiguous = 1;
    if (ambiguous) continue;
    check(early >= 0 && early < time_model.bin() + 1,
          $sformatf("PPS edge %0d at %s is %s prior boundary %s", e, tfix_str(pin),
                    tfix_str(early), tfix_str(boundary)));
    if (e < pps_dec.width_bins.size()) begin
      check(pps_dec.width_bins[e] == 50, $sformatf("PPS width %0d bins", pps_dec.width_bins[e]));
    end
  end

  // The one-second boundary is marked after the backward step, once
  begin
    int at_second = 0;
    for (int e = 0; e < pps_dec.rise_cycle.size(); e++) begin
      tfix_t pin = pin_time(pps_dec.rise_cycle[e], pps_dec.rise_bin[e], ser_latency);
      if (pin > SecUnit - interval / 2 && pin <= SecUnit) at_second++;
    end
    check(at_second == 1, $sformatf("one-second boundary marked %0d times", at_second));
  end
endtask

// Reference timestamps, glitch filter and the DAC frame
task automatic test_ref_dac();
  tfix_t expected;
  logic [31:0] lo, hi, ns, frac, count_before, count_after;
  bit glitch_irq;
  int widths[4] = '{100, 8, 7, 3};
  wr(RegDesLatency, 7);
  wr(RegGlitchMin, 8);
  wait_cycles(200);
  calibrate();
  foreach (widths[w]) begin
    longint position = 8 * (cycle + 40) + $urandom_range(0, 7);
    longint edge_cycle = position / 8;
    int edge_bin = int'(position % 8);
    rd(RegCntGlitch, count_before);
    clear_irq();
    ref_src.add(position, widths[w]);
    wait_cycles(200);
    rd(RegRefTsSecLo, lo);
    rd(RegRefTsSecHi, hi);
    rd(RegRefTsNs, ns);
    rd(RegRefTsFrac, frac);
    rd(RegCntGlitch, count_after);
    irq_bit(IrqGlitch, glitch_irq);
    expected = time_model.at(edge_cycle) + tfix_t'(edge_bin - 7) * time_model.bin();
    if (widths[w] >= 8) begin
      check(tfix_from({hi[15:0], lo}, ns[29:0], frac) == expected,
            $sformatf("reference width %0d: timestamp %s, expected %s", widths[w],
                      tfix_str(tfix_from({hi[15:0], lo}, ns[29:0], frac)), tfix_str(expected)));
      check(count_after == count_before, "glitch counted for an accepted pulse");
    end else begin
      check(count_after == count_before + 1 && glitch_irq,
            $sformatf("reference width %0d not counted as a glitch", widths[w]));
      check(tfix_from({hi[15:0], lo}, ns[29:0], frac) != expected, "glitch stored a timestamp");
    end
    wait_cycles(500);
  end

  // Send a DAC word by hand
  wr(RegDacDiv, 2);
  wr(RegServoCtrl, 32'h2);
  wr(RegDacWord, 32'hA5C3E);
  wait_cycles(400);
  check(dac_dec.frames.size() == 1, $sformatf("%0d DAC frames", dac_dec.frames.size()));
  if (dac_dec.frames.size() == 1) begin
    check(dac_dec.frame_bits[0] == 24 && dac_dec.frames[0] == 24'h0A5C3E,
          $sformatf("DAC frame 0x%06h with %0d bits", dac_dec.frames[0], dac_dec.frame_bits[0]));
  end
  foreach (dac_dec.half_periods[i]) begin
    if (i < dac_dec.half_periods.size() - 1) begin
      check(dac_dec.half_periods[i] == 3,
            $sformatf("DAC half period %0d cycles", dac_dec.half_periods[i]));
    end
  end
endtask

// Converter test patterns and overranged bins
task automatic test_converter();
  localparam logic [11:0] RegTpCtrl = 12'h190;
  localparam logic [11:0] RegTpErrX = 12'h194;
  localparam logic [11:0] RegTpErrY = 12'h198;
  localparam logic [11:0] RegCntOverrange = 12'h220;
  localparam logic [11:0] RegTrimXGain = 12'h184;
  localparam logic [11:0] RegTrimYGain = 12'h18C;
  logic [31:0] status, errors_x, errors_y, overranged;
  bit tp_irq;
  tfix_t t0;

  // Lock on the ramp, then count injected errors
  for (int mode = 1; mode <= 2; mode++) begin
    adc_mode = mode;
    wr(RegTpCtrl, mode == 2 ? 32'h3 : 32'h1);
    wr(RegCmd, 32'h10);
    wait_cycles(200);
    rd(RegStatus, status);
    check(status[7] && status[8], $sformatf("pattern %0d: checkers not locked, STATUS 0x%08h", mode,
                                            status));
    rd(RegTpErrX, errors_x);
    rd(RegTpErrY, errors_y);
    check(errors_x == 0 && errors_y == 0,
          $sformatf("pattern %0d: %0d and %0d errors on a clean pattern", mode, errors_x, errors_y));
    clear_irq();
    inject_errors = 3;
    wait_cycles(200);
    rd(RegTpErrX, errors_x);
    rd(RegTpErrY, errors_y);
    irq_bit(22, tp_irq);
    check(errors_x == 3 && errors_y == 3 && tp_irq,
          $sformatf("pattern %0d: 3 injected errors counted as %0d and %0d, IRQ %0d", mode,
                    errors_x, errors_y, tp_irq));
    rd(RegStatus, status);
    check(status[7] && status[8], $sformatf("pattern %0d: lock lost after single errors", mode));
  end
  // A checker on the wrong pattern never locks and counts nothing
  adc_mode = 1;
  wr(RegTpCtrl, 32'h3);
  wr(RegCmd, 32'h10);
  wait_cycles(300);
  rd(RegStatus, status);
  rd(RegTpErrX, errors_x);
  rd(RegTpErrY, errors_y);
  check(!status[7] && !status[8] && errors_x == 0 && errors_y == 0,
        $sformatf("PRBS checker on a ramp: STATUS 0x%08h, errors %0d and %0d", status, errors_x,
                  errors_y));
  wr(RegTpCtrl, 0);

  // Full-scale codes overrange every in-window bin
  adc_mode = 3;
  wr(RegSerLatency, ser_latency);
  set_config(10_000, 0, 64, 43, 32'h0010_0000);
  wr(RegCntOverrange, 0);
  wr(RegCtrl, 1);
  arm_after(30_000, t0);
  wait_launches(4, 200_000);
  wait_cycles(3000);
  wr(RegCtrl, 0);
  wait_cycles(6000);
  rd(RegCntOverrange, overranged);
  check(overranged == 64 * launch_dec.rise_cycle.size(),
        $sformatf("CNT_OVERRANGE %0d after %0d windows of 64 bins", overranged,
                  launch_dec.rise_cycle.size()));
  check(last_trailer[95:72] == 64 && last_trailer[127:120] == 8'hE5,
        $sformatf("trailer overranged count %0d", last_trailer[95:72]));

  // Trim saturation overranges codes below full scale, positive on X and negative on Y
  wr(RegTrimXGain, 32'h8000);
  wr(RegTrimYGain, 32'h8000);
  for (int mode = 4; mode <= 5; mode++) begin
    adc_mode = mode;
    wr(RegCntOverrange, 0);
    launch_dec.clear();
    wr(RegCtrl, 1);
    arm_after(30_000, t0);
    wait_launches(3, 200_000);
    wait_cycles(3000);
    wr(RegCtrl, 0);
    wait_cycles(6000);
    rd(RegCntOverrange, overranged);
    check(overranged == 64 * launch_dec.rise_cycle.size(),
          $sformatf("%s saturation: CNT_OVERRANGE %0d after %0d windows of 64 bins",
                    mode == 4 ? "positive" : "negative", overranged, launch_dec.rise_cycle.size()));
  end
endtask


// Wait for the falling edge in a cycle, so that an APB task called next starts its setup phase
// in the cycle after it
task automatic wait_until(longint target);
  do @(negedge clk); while (cycle < target);
endtask

// Two transfers back to back, the second setup phase straight after the first access phase
task automatic apb_pair(input bit write1, input logic [11:0] addr1, input logic [31:0] data1,
                        input bit write2, input logic [11:0] addr2, input logic [31:0] data2,
                        output logic [31:0] rdata1, output logic [31:0] rdata2, output bit err1,
                        output bit err2, output longint access1);
  @(negedge clk);
  psel = 1;
  penable = 0;
  pwrite = write1;
  paddr = addr1;
  pwdata = data1;
  pstrb = write1 ? 4'hF : 4'h0;
  @(negedge clk);
  penable = 1;
  access1 = cycle;
  @(posedge clk);
  check(pready === 1'b1, "first transfer of a pair not ready");
  rdata1 = prdata;
  err1 = pslverr;
  @(negedge clk);
  penable = 0;
  pwrite = write2;
  paddr = addr2;
  pwdata = data2;
  pstrb = write2 ? 4'hF : 4'h0;
  @(negedge clk);
  penable = 1;
  @(posedge clk);
  check(pready === 1'b1, "second transfer of a pair not ready");
  rdata2 = prdata;
  err2 = pslverr;
  @(negedge clk);
  psel = 0;
  penable = 0;
endtask

// Load the step registers
task automatic set_step(longint delta_ns, logic [31:0] delta_frac);
  logic [63:0] sec_part = 64'(delta_ns / 64'sd1_000_000_000);
  longint ns_part = delta_ns % 64'sd1_000_000_000;
  wr(RegStepSecLo, sec_part[31:0]);
  wr(RegStepSecHi, {16'h0, sec_part[47:32]});
  wr(RegStepNs, 32'(ns_part) & 32'h7FFF_FFFF);
  wr(RegStepFrac, delta_frac);
endtask

function automatic tfix_t step_amount(longint delta_ns, logic [31:0] delta_frac);
  return (tfix_t'(delta_ns) <<< 32) + tfix_t'(delta_frac);
endfunction

// Find the cycles in which the recorded time did not advance by one addend
function automatic void find_jumps(longint first, longint last, output longint jumps[$]);
  jumps.delete();
  for (longint c = first + 1; c <= last; c++) begin
    if (!time_trace.exists(c) || !time_trace.exists(c - 1)) begin
      check(0, $sformatf("time not recorded in cycle %0d", c));
      return;
    end
    if (time_trace[c] - time_trace[c-1] != time_model.addend) jumps.push_back(c);
  end
endfunction

// Compare the recorded time with the model, cycle by cycle
function automatic void check_trace(longint first, longint last, string what);
  int bad = 0;
  for (longint c = first; c <= last; c++) begin
    if (time_trace.exists(c) && time_trace[c] != time_model.at(c)) begin
      if (bad < 4) begin
        check(0, $sformatf("%s: time %s in cycle %0d, model %s", what, tfix_str(time_trace[c]), c,
                           tfix_str(time_model.at(c))));
      end
      bad++;
    end
  end
  if (bad > 4) check(0, $sformatf("%s: %0d more cycles differ", what, bad - 4));
endfunction

// Recorded time where there is one, else the model's
function automatic tfix_t recorded_time(longint c);
  return time_trace.exists(c) ? time_trace[c] : time_model.at(c);
endfunction

// Step the model at cycle J
function automatic void model_step(longint effect, tfix_t delta);
  time_model.add_segment(effect, effect, time_model.at(effect) + delta);
endfunction

// A CMD.STEP that meets a resynchronization in its access cycle is held, not lost
task automatic test_step_busy_hold();
  tfix_t delta1 = step_amount(1_234, 32'h8000_0000);
  tfix_t delta2 = step_amount(-777, 32'h1234_5678);
  logic [31:0] rdata1, rdata2, status;
  bit err1, err2;
  longint access, effect, access2;
  longint jumps[$];
  wr(RegSerLatency, ser_latency);
  wait_cycles(200);
  calibrate();
  trace_time = 1;
  set_step(1_234, 32'h8000_0000);

  // Change SER_LATENCY and write CMD.STEP back to back
  // The resynchronization starts in the setup cycle of CMD.STEP, so STEP_BUSY reads 0 there.
  apb_pair(1, RegSerLatency, ser_latency + 1, 1, RegCmd, 32'h8, rdata1, rdata2, err1, err2, access);
  check(!err1, "SER_LATENCY write answered PSLVERR");
  check(!err2, "CMD.STEP in the setup cycle of a resynchronization answered PSLVERR");
  effect = access + 1 + 2 * StepCycles;
  $display("[%0d] resynchronization from cycle %0d, held step expected in cycle %0d", cycle,
           access + 1, effect);

  // A second CMD.STEP while the first is held is refused
  rd(RegStatus, status);
  check(status[10], "STEP_BUSY reads 0 while a step is held");
  wr_expect_err(RegCmd, 32'h8);

  // STEP_BUSY falls exactly when the held step has finished
  wait_until(effect - 2);
  apb_pair(0, RegStatus, '0, 0, RegStatus, '0, rdata1, rdata2, err1, err2, access2);
  check(access2 == effect, $sformatf("STATUS pair set up in cycle %0d, expected %0d", access2 - 1,
                                     effect - 1));
  check(rdata1[10] && !rdata2[10],
        $sformatf("STEP_BUSY read %0d in cycle %0d and %0d in cycle %0d, expected 1 and 0",
                  rdata1[10], effect - 1, rdata2[10], effect + 1));
  wait_cycles(200);
  model_step(effect, delta1);
  find_jumps(access - 10, cycle - 5, jumps);
  check(jumps.size() == 1 && jumps[0] == effect,
        $sformatf("%0d steps seen, first in cycle %0d, expected one in cycle %0d", jumps.size(),
                  jumps.size() > 0 ? jumps[0] : -1, effect));
  check_trace(access - 10, cycle - 5, "held step");

  // A step on a free time base takes effect 65 cycles after its access cycle
  set_step(-777, 32'h1234_5678);
  begin
    logic [31:0] rdata;
    bit err;
    apb(1, RegCmd, 32'h8, rdata, err, access2);
    check(!err, "CMD.STEP on a free time base answered PSLVERR");
  end
  wait_cycles(200);
  model_step(access2 + 1 + StepCycles, delta2);
  find_jumps(access2 - 10, cycle - 5, jumps);
  check(jumps.size() == 1 && jumps[0] == access2 + 1 + StepCycles,
        $sformatf("%0d steps seen, first in cycle %0d, expected one in cycle %0d", jumps.size(),
                  jumps.size() > 0 ? jumps[0] : -1, access2 + 1 + StepCycles));
  check_trace(access2 - 10, cycle - 5, "free step");
  $display("[%0d] held step in cycle %0d and free step in cycle %0d as the model predicts", cycle,
           effect, access2 + 1 + StepCycles);

  // Force servo requests on the time base's own port, because the servo loop stays off here
  // A servo request in the cycle that takes a software step is held and taken when that step
  // ends. A second one while the first is held is ignored.
  set_step(2_500, 32'h0);
  begin
    step_t servo_first = '{valid: 1'b1, sec: '0, ns: 31'sd333, frac: 32'hC000_0000};
    step_t servo_second = '{valid: 1'b1, sec: '0, ns: -31'sd5_000, frac: 32'h0};
    longint setup_cycle = cycle + 30;
    longint taken = setup_cycle + 2;
    logic [31:0] rdata;
    bit err;
    wait_until(setup_cycle - 1);
    apb(1, RegCmd, 32'h8, rdata, err, access2);
    check(!err && access2 == setup_cycle + 1,
          $sformatf("CMD.STEP access in cycle %0d, error %0d", access2, err));
    force u_dut.u_time_base.servo_step_i = servo_first;
    wait_until(taken + 1);
    release u_dut.u_time_base.servo_step_i;
    wait_until(taken + 10);
    force u_dut.u_time_base.servo_step_i = servo_second;
    wait_until(taken + 11);
    release u_dut.u_time_base.servo_step_i;
    wait_cycles(300);
    model_step(taken + StepCycles, step_amount(2_500, 32'h0));
    model_step(taken + 2 * StepCycles, step_amount(333, 32'hC000_0000));
    find_jumps(access2 - 10, cycle - 5, jumps);
    check(jumps.size() == 2 && jumps[0] == taken + StepCycles
          && jumps[1] == taken + 2 * StepCycles,
          $sformatf("%0d steps seen, in cycles %0d and %0d, expected %0d and %0d", jumps.size(),
                    jumps.size() > 0 ? jumps[0] : -1, jumps.size() > 1 ? jumps[1] : -1,
                    taken + StepCycles, taken + 2 * StepCycles));
    check_trace(access2 - 10, cycle - 5, "servo step held behind a software step");
    $display("[%0d] software step in cycle %0d, held servo step in cycle %0d", cycle,
             taken + StepCycles, taken + 2 * StepCycles);
  end
  trace_time = 0;
  time_trace.delete();
endtask

// Reference edges in the cycles around a step are stamped in the time of their own word
task automatic test_ref_step_edge();
  int offsets[7] = '{-4, -3, -2, -1, 0, 1, 2};
  logic [31:0] lo, hi, ns, frac;
  wr(RegDesLatency, 7);
  wr(RegGlitchMin, 8);
  wait_cycles(200);
  calibrate();
  trace_time = 1;
  foreach (offsets[i]) begin
    longint delta_ns = (i % 2 == 0) ? 1_000 + 37 * i : -900 - 41 * i;
    logic [31:0] delta_frac = $urandom();
    longint setup_cycle, effect, edge_cycle;
    int edge_bin = $urandom_range(0, 7);
    longint jumps[$];
    tfix_t expected, stamp;
    logic [31:0] rdata;
    bit err;
    longint access;
    set_step(delta_ns, delta_frac);
    setup_cycle = cycle + 40;
    effect = setup_cycle + 2 + StepCycles;
    edge_cycle = effect + offsets[i];
    ref_src.add(8 * edge_cycle + edge_bin, 100);
    wait_until(setup_cycle - 1);
    apb(1, RegCmd, 32'h8, rdata, err, access);
    check(!err && access == setup_cycle + 1, $sformatf("CMD.STEP access in cycle %0d, error %0d",
                                                       access, err));
    wait_cycles(300);
    find_jumps(setup_cycle, cycle - 5, jumps);
    check(jumps.size() == 1 && jumps[0] == effect,
          $sformatf("step seen in %0d cycles, first %0d, expected cycle %0d", jumps.size(),
                    jumps.size() > 0 ? jumps[0] : -1, effect));
    model_step(effect, step_amount(delta_ns, delta_frac));
    rd(RegRefTsSecLo, lo);
    rd(RegRefTsSecHi, hi);
    rd(RegRefTsNs, ns);
    rd(RegRefTsFrac, frac);
    stamp = tfix_from({hi[15:0], lo}, ns[29:0], frac);
    expected = time_model.at(edge_cycle) + tfix_t'(edge_bin - 7) * time_model.bin();
    $display("[%0d] edge word %0d cycles from the step, bin %0d: stamp %s, expected %s", cycle,
             offsets[i], edge_bin, tfix_str(stamp), tfix_str(expected));
    check(stamp == expected,
          $sformatf("edge %0d cycles from a step of %0d ns: stamp %s, expected %s", offsets[i],
                    delta_ns, tfix_str(stamp), tfix_str(expected)));
    wait_cycles(200);
  end
  trace_time = 0;
  time_trace.delete();
endtask

// Grid index of a launch edge, with a check that it lies on the grid
function automatic int launch_index(int e, tfix_t t0, tfix_t period);
  tfix_t pin = pin_time(launch_dec.rise_cycle[e], launch_dec.rise_bin[e], ser_latency);
  longint k = longint'((pin - t0 + period - 1) / period);
  tfix_t early = t0 + tfix_t'(k) * period - pin;
  check(early >= 0 && early < time_model.bin() + 1,
        $sformatf("launch %0d at %s is %s before grid point %0d", e, tfix_str(pin), tfix_str(early),
                  k));
  return int'(k);
endfunction

// Steps that reach the scheduler while it adds periods for passed grid points
task automatic test_step_catchup();
  tfix_t t0;
  tfix_t period = tfix_t'(10_000) <<< 32;
  tfix_t lead;
  longint min_spacing = longint'((tfix_t'(8) * period) / Addend);
  longint l, h, effect1, effect2, trace_start;
  longint jumps[$];
  int prior_launches, k_next, k_model, k_after;
  logic [31:0] skipped, status;
  bit disarm_irq;
  wr(RegSerLatency, ser_latency);
  lead = tfix_t'(16 + ser_latency) * time_model.bin();
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);
  wr(RegCntLaunchSkipped, 0);
  arm_after(30_000, t0);
  wait_launches(3, 200_000);
  prior_launches = launch_dec.rise_cycle.size();
  k_next = launch_index(prior_launches - 1, t0, period) + 1;

  // A forward step of 0.3 s leaves about 30,000 grid points to pass, and a backward step of 0.2 s
  // arrives while they are being passed
  trace_time = 1;
  trace_start = cycle + 1;
  do_step(300_000_000, l, h);
  do_step(-200_000_000, l, h);
  find_jumps(trace_start + 1, h, jumps);
  check(jumps.size() == 2, $sformatf("%0d steps seen in the time, expected 2", jumps.size()));
  trace_time = 0;
  if (jumps.size() == 2) begin
    effect1 = jumps[0];
    effect2 = jumps[1];
    check(launch_dec.rise_cycle.size() == prior_launches, "launch between the two steps");

    // Pass one grid point per cycle from the first step on, then find the first one ahead
    k_model = k_next + int'(effect2 - effect1);
    check(t0 + tfix_t'(k_model) * period < time_trace[effect2] + lead,
          "the second step did not reach the scheduler while it passed grid points");
    for (longint c = effect2; t0 + tfix_t'(k_model) * period < recorded_time(c) + lead; c++) begin
      k_model++;
    end
    $display("[%0d] steps in cycles %0d and %0d, first grid point ahead %0d", cycle, effect1,
             effect2, k_model);
  end
  time_trace.delete();
  wait_launches(prior_launches + 3, 300_000);

  // Every launch on the grid, the first one after the steps where the model puts it
  if (launch_dec.rise_cycle.size() > prior_launches) begin
    int last_k = 0;
    k_after = launch_index(prior_launches, t0, period);
    check(k_after >= k_model - 1 && k_after <= k_model + 1,
          $sformatf("first launch after the steps on grid point %0d, model %0d (one either side)",
                    k_after, k_model));
    for (int e = 0; e < launch_dec.rise_cycle.size(); e++) begin
      int k = launch_index(e, t0, period);
      if (e > 0) begin
        longint spacing = 8 * (launch_dec.rise_cycle[e] - launch_dec.rise_cycle[e-1])
            + launch_dec.rise_bin[e] - launch_dec.rise_bin[e-1];
        check(spacing >= min_spacing, $sformatf("launch %0d only %0d bins after the previous one",
                                                e, spacing));
        check(k > last_k, $sformatf("grid index went from %0d to %0d", last_k, k));
      end
      last_k = k;
    end
    rd(RegCntLaunchSkipped, skipped);
    $display("[%0d] %0d launches up to grid point %0d, %0d skipped", cycle,
             launch_dec.rise_cycle.size(), last_k, skipped);
    check(longint'(skipped) == longint'(last_k + 1 - launch_dec.rise_cycle.size()),
          $sformatf("CNT_LAUNCH_SKIPPED %0d, grid gaps %0d", skipped,
                    last_k + 1 - launch_dec.rise_cycle.size()));
  end

  // Two forward steps of 0.7 s leave the countdown's range and disarm
  clear_irq();
  do_step(700_000_000, l, h);
  wait_cycles(20);
  rd(RegStatus, status);
  check(status[2], "disarmed by a single forward step of 0.7 s");
  do_step(700_000_000, l, h);
  wait_cycles(100);
  irq_bit(IrqStepDisarm, disarm_irq);
  rd(RegStatus, status);
  check(disarm_irq && !status[2],
        $sformatf("second forward step of 0.7 s: STEP_DISARM %0d, ARMED %0d, expected 1 and 0",
                  disarm_irq, status[2]));

  // So do two backward steps of 0.7 s
  clear_irq();
  launch_dec.clear();
  arm_after(30_000, t0);
  wait_launches(2, 200_000);
  do_step(-700_000_000, l, h);
  wait_cycles(20);
  rd(RegStatus, status);
  check(status[2], "disarmed by a single backward step of 0.7 s");
  do_step(-700_000_000, l, h);
  wait_cycles(100);
  irq_bit(IrqStepDisarm, disarm_irq);
  rd(RegStatus, status);
  check(disarm_irq && !status[2],
        $sformatf("second backward step of 0.7 s: STEP_DISARM %0d, ARMED %0d, expected 1 and 0",
                  disarm_irq, status[2]));
  wr(RegCtrl, 0);
endtask

// Load T0 a given delay after the current time, in whole ns
task automatic load_t0(input longint delay_ns, output tfix_t t0);
  tfix_t now;
  tfix_t t0_ns;
  longint access_cycle;
  read_time(now, access_cycle);
  time_model.calibrate(access_cycle, now);
  t0_ns = (now >>> 32) + delay_ns;
  t0 = t0_ns <<< 32;
  wr(RegT0SecLo, 32'(t0_ns / 64'd1_000_000_000));
  wr(RegT0SecHi, 32'((t0_ns / 64'd1_000_000_000) >> 32));
  wr(RegT0Ns, 32'(t0_ns % 64'd1_000_000_000));
endtask

// Check that launches are consecutive grid points from 0
task automatic check_consecutive(tfix_t t0, tfix_t period, int gate, string what);
  int indices[$];
  check_launch_grid(t0, period, 0, gate, indices);
  foreach (indices[e]) begin
    check(indices[e] == e, $sformatf("%s: launch %0d on grid point %0d", what, e, indices[e]));
  end
endtask

// ADDEND, SER_LATENCY and DES_LATENCY are refused while armed and apply at stated points otherwise
task automatic test_armed_latency();
  localparam logic [11:0] RegAddendNs = 12'h0A0;
  localparam logic [11:0] RegAddendFrac = 12'h0A4;
  tfix_t t0;
  tfix_t period = tfix_t'(10_000) <<< 32;
  tfix_t new_addend = tfix_t'(64'h1_E000_0100);
  logic [31:0] value, rdata1, rdata2;
  bit err1, err2;
  longint access;
  wr(RegSerLatency, ser_latency);
  wr(RegDesLatency, 7);
  wr(RegGlitchMin, 8);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);
  launch_dec.clear();
  arm_after(30_000, t0);
  wait_launches(2, 200_000);

  // Writes while armed are refused and change nothing
  $display("[%0d] latency and addend writes while armed", cycle);
  wr_expect_err(RegAddendNs, 2);
  wr_expect_err(RegAddendFrac, 0);
  wr_expect_err(RegSerLatency, ser_latency + 4);
  wr_expect_err(RegDesLatency, 3);
  rd(RegAddendNs, value);
  check(value == 1, $sformatf("ADDEND_NS reads %0d after a refused write", value));
  rd(RegAddendFrac, value);
  check(value == 32'hE000_0000, $sformatf("ADDEND_FRAC reads 0x%08h after a refused write", value));
  rd(RegSerLatency, value);
  check(value == ser_latency, $sformatf("SER_LATENCY reads %0d after a refused write", value));
  rd(RegDesLatency, value);
  check(value == 7, $sformatf("DES_LATENCY reads %0d after a refused write", value));
  wait_launches(8, 200_000);
  check_consecutive(t0, period, 60, "after refused writes");

  // A write in the cycle after an ARM access is refused too
  $display("[%0d] SER_LATENCY write straight after ARM", cycle);
  wr(RegCmd, 32'h4);
  wait_cycles(100);
  launch_dec.clear();
  load_t0(30_000, t0);
  apb_pair(1, RegCmd, 32'h2, 1, RegSerLatency, ser_latency + 4, rdata1, rdata2, err1, err2, access);
  check(!err1, "ARM answered PSLVERR");
  check(err2, "SER_LATENCY write while an ARM is in progress not refused");
  rd(RegSerLatency, value);
  check(value == ser_latency, $sformatf("SER_LATENCY reads %0d after a refused write", value));
  wait_launches(4, 200_000);
  check_consecutive(t0, period, 60, "after a write during ARM");

  // A SER_LATENCY write while disarmed applies from the next ARM
  $display("[%0d] SER_LATENCY write while disarmed", cycle);
  wr(RegCmd, 32'h4);
  wait_cycles(100);
  ser_latency = ser_latency + 3;
  wr(RegSerLatency, ser_latency);
  launch_dec.clear();
  arm_after(30_000, t0);
  wait_launches(4, 200_000);
  check_consecutive(t0, period, 60, "after a new SER_LATENCY");
  wr(RegCmd, 32'h4);
  wr(RegCtrl, 0);
  wait_cycles(100);

  // A DES_LATENCY write applies to edges whose word arrives 64 cycles or more after its access
  $display("[%0d] DES_LATENCY write while disarmed", cycle);
  begin
    logic [31:0] lo, hi, ns, frac;
    longint position;
    tfix_t expected, stamp;
    logic [31:0] rdata;
    bit err;
    apb(1, RegDesLatency, 3, rdata, err, access);
    check(!err, "DES_LATENCY write while disarmed answered PSLVERR");
    calibrate();
    position = 8 * (access + 64) + $urandom_range(0, 7);
    check(position > 8 * (cycle + 2), "reference edge placed too late for its word");
    ref_src.add(position, 100);
    wait_cycles(300);
    rd(RegRefTsSecLo, lo);
    rd(RegRefTsSecHi, hi);
    rd(RegRefTsNs, ns);
    rd(RegRefTsFrac, frac);
    stamp = tfix_from({hi[15:0], lo}, ns[29:0], frac);
    expected = time_model.at(position / 8) + tfix_t'(position % 8 - 3) * time_model.bin();
    check(stamp == expected, $sformatf("timestamp %s with DES_LATENCY 3, expected %s",
                                       tfix_str(stamp), tfix_str(expected)));
  end

  // An ADDEND write while disarmed sets the increment from four cycles after its access on
  $display("[%0d] ADDEND_FRAC write while disarmed", cycle);
  begin
    logic [31:0] rdata;
    bit err;
    trace_time = 1;
    wait_cycles(20);
    apb(1, RegAddendFrac, 32'hE000_0100, rdata, err, access);
    check(!err, "ADDEND_FRAC write while disarmed answered PSLVERR");
    wait_cycles(20);
    for (longint c = access - 8; c < access + 12; c++) begin
      tfix_t increment = time_trace[c+1] - time_trace[c];
      tfix_t expected = (c >= access + 4) ? new_addend : time_model.addend;
      check(increment == expected, $sformatf("time advanced by %s from cycle %0d, expected %s",
                                             tfix_str(increment), c, tfix_str(expected)));
    end
    trace_time = 0;
    time_trace.delete();

    // Restore the addend once the resynchronization is over, because it refuses addend writes
    wait_cycles(100);
    wr(RegAddendFrac, 32'hE000_0000);
    wait_cycles(200);
    calibrate();
  end
endtask

// The header residual is the grid time less the start of the edge's bin, rounded down
task automatic test_launch_residual();
  localparam logic [11:0] RegAddendFrac = 12'h0A4;
  tfix_t odd_addend = tfix_t'(64'h1_E000_0005);
  tfix_t period = (tfix_t'(10_001) <<< 32) + tfix_t'(32'h4000_0000);
  tfix_t t0;
  int checked = 0;
  wr(RegAddendFrac, 32'hE000_0005);
  time_model.addend = odd_addend;
  ser_latency = 3;
  wr(RegSerLatency, ser_latency);
  wait_cycles(200);
  calibrate();
  set_config(10_001, 32'h4000_0000, 32, 43, 32'h0010_0000);
  wr(RegCtrl, 1);
  launch_dec.clear();
  header_index.delete();
  header_time.delete();
  header_residual.delete();
  arm_after(30_000, t0);
  wait_launches(12, 200_000);
  wait_cycles(20_000);

  // Work in eighths of 2^-32 ns, where a bin of this addend is exact
  for (int e = 0; e < launch_dec.rise_cycle.size(); e++) begin
    tfix_t pin8 = 8 * time_model.at(launch_dec.rise_cycle[e])
        + tfix_t'(launch_dec.rise_bin[e] + ser_latency) * odd_addend;
    tfix_t grid8 = 8 * (t0 + tfix_t'(e) * period);
    tfix_t early8 = grid8 - pin8;
    check(early8 >= 0 && early8 < odd_addend + 8,
          $sformatf("launch %0d edge %0d eighths of 2^-32 ns before grid point %0d", e, early8, e));
    foreach (header_index[h]) begin
      if (header_index[h] == e) begin
        int expected = int'(early8 >>> 19);
        check(header_residual[h] == expected,
              $sformatf("pulse %0d: residual %0d, expected %0d", e, header_residual[h], expected));
        check(header_time[h] == (pin8 >>> 35) <<< 32,
              $sformatf("pulse %0d: header time %s, edge bin at %s", e, tfix_str(header_time[h]),
                        tfix_str(pin8 >>> 3)));
        checked++;
      end
    end
  end
  $display("[%0d] %0d header residuals checked against the grid", cycle, checked);
  check(checked >= 10, $sformatf("only %0d headers matched a launch", checked));
  wr(RegCmd, 32'h4);
  wr(RegCtrl, 0);
  wait_cycles(100);
  wr(RegAddendFrac, 32'hE000_0000);
  time_model.addend = Addend;
  wait_cycles(200);
  calibrate();
endtask

task automatic run_test(string name);
  case (name)
    "launch_grid": test_launch_grid();
    "period_change": test_period_change();
    "launch_steps": test_launch_steps();
    "launch_fullwindow": test_launch_fullwindow();
    "arm_newset": test_arm_newset();
    "apply_checks": test_apply_checks();
    "pps_time": test_pps_time();
    "ref_dac": test_ref_dac();
    "converter": test_converter();
    "launch_subbin_step": test_launch_subbin_step();
    "step_busy_hold": test_step_busy_hold();
    "ref_step_edge": test_ref_step_edge();
    "step_catchup": test_step_catchup();
    "armed_latency": test_armed_latency();
    "launch_residual": test_launch_residual();
    "loop_whole_step": test_loop_whole_step();
    "loop_write_rules": test_loop_write_rules();
    "loop_ref_loss_twice": test_loop_ref_loss_twice();
    "win_overlap_step": test_win_overlap_step();
    "addend_step_race": test_addend_step_race();
    "launch_lead": test_launch_lead();
    "launch_cancel_edge": test_launch_cancel_edge();
    "chirp_gate": test_chirp_gate();
    "arm_held_step": test_arm_held_step();
    "chirp_guard": test_chirp_guard();
    "addend_write_phase": test_addend_write_phase();
    "addend_write_edge": test_addend_write_edge();
    "addend_write_toggle": test_addend_write_toggle();
    "ref_interval_write": test_ref_interval_write();
    "ref_interval_toggle": test_ref_interval_toggle();
    "ref_interval_reset": test_ref_interval_reset();
    default: begin
      $display("TEST FAILED: unknown test %s", name);
      errors++;
    end
  endcase
endtask

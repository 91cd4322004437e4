// Launch lead, step notice and chirp-mode gate tests

localparam int LeadCycles = 48;
localparam logic [11:0] RegChirpBins = 12'h308;
localparam logic [11:0] RegCompBins = 12'h310;
localparam logic [11:0] RegLaunchMode = 12'h340;

// Internal launch and step signals, recorded while lead_watch is set
bit lead_watch;
longint gen_cycle[$];
int gen_bin[$];
int gen_ring[$];
longint port_cycle[$];
int port_bin[$];
int port_ring[$];
longint cancel_cycle[$];
longint disarm_cycle[$];
longint desc_cycle[$];
longint notice_cycle[$];
step_t notice_value[$];
longint applied_cycle[$];
step_t applied_value[$];
longint arm_cycle[$];
longint step_disarm_cycle[$];
longint armed_cycle[$];
int overlap_count;

// Window lengths at the capture output, in cycles with the window bit set
bit window_open;
longint window_cycles;
longint window_lengths[$];

always @(posedge clk) begin
  if (lead_watch && rst_n) begin
    if (u_dut.gen_launch.valid) begin
      gen_cycle.push_back(cycle);
      gen_bin.push_back(int'(u_dut.gen_launch.ser_bin));
      gen_ring.push_back(int'(u_dut.gen_launch.ring_idx));
    end
    if (u_dut.launch.valid) begin
      port_cycle.push_back(cycle);
      port_bin.push_back(int'(u_dut.launch.ser_bin));
      port_ring.push_back(int'(u_dut.launch.ring_idx));
    end
    if (u_dut.gen_cancel) cancel_cycle.push_back(cycle);
    if (u_dut.sched_cmd.disarm) disarm_cycle.push_back(cycle);
    if (u_dut.launch_desc.valid) desc_cycle.push_back(cycle);
    if (u_dut.step_notice.valid) begin
      notice_cycle.push_back(cycle);
      notice_value.push_back(u_dut.step_notice);
    end
    if (u_dut.sched_cmd.arm) arm_cycle.push_back(cycle);
    if (u_dut.cap_events.win_overlap) overlap_count++;
    if (u_dut.sched_events.step_disarm) step_disarm_cycle.push_back(cycle);
    if (u_dut.sched_status.armed) armed_cycle.push_back(cycle);
    if (u_dut.step_applied.valid) begin
      applied_cycle.push_back(cycle);
      applied_value.push_back(u_dut.step_applied);
    end
    if (u_dut.adc_beat.side.win) begin
      if (u_dut.adc_beat.side.sop && !window_open) window_cycles = 0;
      window_open = 1;
      window_cycles++;
    end else if (window_open) begin
      window_lengths.push_back(window_cycles);
      window_open = 0;
    end
  end
end

// Clear the records
function automatic void lead_clear();
  gen_cycle.delete();
  gen_bin.delete();
  gen_ring.delete();
  port_cycle.delete();
  port_bin.delete();
  port_ring.delete();
  cancel_cycle.delete();
  disarm_cycle.delete();
  desc_cycle.delete();
  notice_cycle.delete();
  notice_value.delete();
  applied_cycle.delete();
  applied_value.delete();
  arm_cycle.delete();
  step_disarm_cycle.delete();
  armed_cycle.delete();
  window_lengths.delete();
  window_open = 0;
  overlap_count = 0;
endfunction

function automatic bit has_cycle(longint list[$], longint value);
  foreach (list[i]) if (list[i] == value) return 1;
  return 0;
endfunction

// Check the records against the launch lead rules
function automatic void check_lead_records(longint horizon);
  int matched = 0;
  foreach (port_cycle[p]) begin
    bit found = 0;
    foreach (gen_cycle[g]) begin
      if (gen_cycle[g] == port_cycle[p] - LeadCycles) begin
        found = 1;
        check(gen_bin[g] == port_bin[p] && gen_ring[g] == port_ring[p],
              $sformatf("launch_o in cycle %0d bin %0d ring %0d, gen_launch_o bin %0d ring %0d",
                        port_cycle[p], port_bin[p], port_ring[p], gen_bin[g], gen_ring[g]));
      end
    end
    check(found, $sformatf("launch_o in cycle %0d without gen_launch_o %0d cycles earlier",
                           port_cycle[p], LeadCycles));
    if (found) matched++;
  end
  foreach (gen_cycle[g]) begin
    longint due = gen_cycle[g] + LeadCycles;
    bit cancelled = 0;
    foreach (cancel_cycle[c]) begin
      if (cancel_cycle[c] > gen_cycle[g] && cancel_cycle[c] < due) cancelled = 1;
    end
    if (due > horizon) continue;
    check(has_cycle(port_cycle, due) != cancelled,
          $sformatf("gen_launch_o in cycle %0d: launch_o %0d cycles later %0d, cancelled %0d",
                    gen_cycle[g], LeadCycles, has_cycle(port_cycle, due), cancelled));
  end
  foreach (cancel_cycle[c]) begin
    check(has_cycle(disarm_cycle, cancel_cycle[c] - 1),
          $sformatf("gen_cancel_o in cycle %0d without a disarm in the cycle before",
                    cancel_cycle[c]));
  end
  foreach (notice_cycle[n]) begin
    bit found = 0;
    foreach (applied_cycle[a]) begin
      if (applied_cycle[a] == notice_cycle[n] + LeadCycles) begin
        found = 1;
        check(applied_value[a] == notice_value[n],
              $sformatf("step_o in cycle %0d differs from its notice", applied_cycle[a]));
      end
    end
    if (notice_cycle[n] + LeadCycles <= horizon) begin
      check(found, $sformatf("step_notice_o in cycle %0d without step_o %0d cycles later",
                             notice_cycle[n], LeadCycles));
    end
  end
  foreach (applied_cycle[a]) begin
    check(has_cycle(notice_cycle, applied_cycle[a] - LeadCycles),
          $sformatf("step_o in cycle %0d without step_notice_o %0d cycles earlier",
                    applied_cycle[a], LeadCycles));
  end
  $display("[%0d] lead records: %0d gen_launch_o, %0d launch_o matched, %0d gen_cancel_o, %0d notices",
           cycle, gen_cycle.size(), matched, cancel_cycle.size(), notice_cycle.size());
endfunction

// Wait for the next gen_launch_o and return its cycle
task automatic wait_gen_launch(output longint gen_at);
  int prior = gen_cycle.size();
  longint start = cycle;
  while (gen_cycle.size() == prior && cycle - start < 100_000) @(posedge clk);
  check(gen_cycle.size() > prior, "no gen_launch_o within 100,000 cycles");
  gen_at = (gen_cycle.size() > prior) ? gen_cycle[gen_cycle.size()-1] : -1;
endtask

// Write DISARM and return the cycle in which the scheduler sees it
task automatic disarm_now(output longint seen);
  int prior = disarm_cycle.size();
  wr(RegCmd, 32'h4);
  wait_cycles(4);
  check(disarm_cycle.size() > prior, "DISARM did not reach the scheduler");
  seen = (disarm_cycle.size() > prior) ? disarm_cycle[prior] : -1;
endtask

// gen_launch_o leads launch_o by 48 cycles, across steps, and step_notice_o leads step_o
task automatic test_launch_lead();
  tfix_t t0;
  longint lo, hi;
  longint gen_at, seen;
  wr(RegSerLatency, ser_latency);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);
  lead_clear();
  lead_watch = 1;
  launch_dec.clear();
  arm_after(30_000, t0);
  wait_launches(5, 200_000);
  do_step(7_000, lo, hi);
  wait_launches(8, 200_000);
  do_step(-4_000, lo, hi, 32'h8000_0000);
  wait_launches(11, 200_000);
  check(notice_cycle.size() == 2, $sformatf("%0d step notices for two steps", notice_cycle.size()));

  // A disarm just after gen_launch_o cancels that launch
  $display("[%0d] disarm with a launch held", cycle);
  wait_gen_launch(gen_at);
  disarm_now(seen);
  wait_cycles(200);
  check(has_cycle(cancel_cycle, seen + 1),
        $sformatf("no gen_cancel_o in cycle %0d after the disarm in %0d", seen + 1, seen));
  check(cancel_cycle.size() == 1, $sformatf("%0d gen_cancel_o pulses", cancel_cycle.size()));
  check(port_cycle[port_cycle.size()-1] <= seen + 1,
        $sformatf("launch_o in cycle %0d after the disarm in %0d", port_cycle[port_cycle.size()-1],
                  seen));
  check(desc_cycle[desc_cycle.size()-1] <= seen + 4,
        $sformatf("descriptor in cycle %0d after the disarm in %0d", desc_cycle[desc_cycle.size()-1],
                  seen));
  check(launch_dec.rise_cycle[launch_dec.rise_cycle.size()-1] <= seen + 1,
        $sformatf("gate edge in cycle %0d after the disarm in %0d",
                  launch_dec.rise_cycle[launch_dec.rise_cycle.size()-1], seen));
  check_lead_records(cycle);
  wr(RegCtrl, 0);
  lead_watch = 0;
endtask

// A disarm one or two cycles before launch_o lets it leave or cancels it
task automatic test_launch_cancel_edge();
  tfix_t t0;
  longint gen_at, seen, call_at, delay;
  lead_clear();
  lead_watch = 1;
  wr(RegSerLatency, ser_latency);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);

  // Measure the delay from the call to the disarm at the scheduler
  arm_after(30_000, t0);
  wait_gen_launch(gen_at);
  @(posedge clk);
  call_at = cycle;
  disarm_now(seen);
  delay = seen - call_at;
  $display("[%0d] DISARM reaches the scheduler %0d cycles after the call", cycle, delay);
  wait_cycles(200);

  for (int lead_left = 1; lead_left <= 2; lead_left++) begin
    longint due;
    int cancels = cancel_cycle.size();
    arm_after(30_000, t0);
    wait_gen_launch(gen_at);
    due = gen_at + LeadCycles;
    while (cycle < due - lead_left - delay) @(posedge clk);
    disarm_now(seen);
    wait_cycles(200);
    $display("[%0d] disarm in cycle %0d, launch_o due in %0d", cycle, seen, due);
    check(seen == due - lead_left,
          $sformatf("disarm landed in cycle %0d, wanted %0d", seen, due - lead_left));
    if (lead_left == 1) begin
      check(has_cycle(port_cycle, due), "launch_o due in the cycle after the disarm did not leave");
      check(cancel_cycle.size() == cancels, "gen_cancel_o for a launch that left");
      check(has_cycle(desc_cycle, due + 3), "no descriptor for the launch that left");
    end else begin
      check(!has_cycle(port_cycle, due), "launch_o two cycles after the disarm left");
      check(has_cycle(cancel_cycle, seen + 1), "no gen_cancel_o for the cancelled launch");
      check(!has_cycle(desc_cycle, due + 3), "descriptor for the cancelled launch");
    end
  end
  check_lead_records(cycle);
  wr(RegCtrl, 0);
  lead_watch = 0;
endtask

// In chirp mode the gate lasts 16 bins per chirp bin and the window adds the look-ahead
task automatic test_chirp_gate();
  tfix_t t0;
  int chirp_bins[2] = '{16, 40};
  int comp_bins[2] = '{16, 100};
  lead_clear();
  lead_watch = 1;
  wr(RegSerLatency, ser_latency);
  for (int m = 0; m < 2; m++) begin
    int window = 32 + comp_bins[m] - 1;
    $display("[%0d] chirp mode, CHIRP_BINS %0d, COMP_BINS %0d", cycle, chirp_bins[m],
             comp_bins[m]);
    wr(RegLaunchMode, 1);
    set_config(10_000, 0, 32, 60, 32'h0010_0000);
    wr(RegChirpBins, chirp_bins[m]);
    wr(RegCompBins, comp_bins[m]);
    wr(RegCtrl, 1);
    launch_dec.clear();
    window_lengths.delete();
    arm_after(30_000, t0);
    wait_launches(6, 200_000);
    wait_cycles(2_000);
    check_consecutive(t0, tfix_t'(10_000) <<< 32, 16 * chirp_bins[m], "chirp mode");
    check(window_lengths.size() >= 5, $sformatf("%0d windows seen", window_lengths.size()));
    foreach (window_lengths[w]) begin
      check(window_lengths[w] == 2 * window,
            $sformatf("window %0d held %0d cycles, expected %0d bins", w, window_lengths[w],
                      window));
    end
    wr(RegCmd, 32'h4);
    wr(RegCtrl, 0);
    wait_cycles(20_000);
  end

  // Back to gate mode, where the window has no look-ahead
  wr(RegLaunchMode, 0);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);
  launch_dec.clear();
  window_lengths.delete();
  arm_after(30_000, t0);
  wait_launches(4, 200_000);
  wait_cycles(2_000);
  check_consecutive(t0, tfix_t'(10_000) <<< 32, 60, "gate mode after chirp mode");
  foreach (window_lengths[w]) begin
    check(window_lengths[w] == 64, $sformatf("gate-mode window %0d held %0d cycles", w,
                                             window_lengths[w]));
  end
  check_lead_records(cycle);
  wr(RegCmd, 32'h4);
  wr(RegCtrl, 0);
  lead_watch = 0;
endtask

// A step whose notice comes before the arm loads the countdown, and whose step_o finds the
// scheduler armed, moves the grid's launches like any step taken while armed
task automatic test_arm_held_step();
  tfix_t t0;
  tfix_t period = tfix_t'(10_000) <<< 32;
  longint deltas[2] = '{7_000, -3_000};
  logic [31:0] rdata1, rdata2, status;
  bit err1, err2, disarm_irq;
  longint access, arm_at, notice_at, applied_at;
  lead_clear();
  lead_watch = 1;
  wr(RegSerLatency, ser_latency);
  set_config(10_000, 0, 32, 60, 32'h0010_0000);
  wr(RegCtrl, 1);
  for (int v = 0; v < 3; v++) begin
    int notices = notice_cycle.size();
    int arms = arm_cycle.size();
    longint delta_ns = (v < 2) ? deltas[v] : -600_000_000;
    launch_dec.clear();
    clear_irq();
    load_t0((v < 2) ? 30_000 : 500_000_000, t0);
    set_step(delta_ns, 0);
    apb_pair(1, RegCmd, 32'h8, 1, RegCmd, 32'h2, rdata1, rdata2, err1, err2, access);
    check(!err1 && !err2, "STEP or ARM answered PSLVERR");
    wait_cycles(200);
    if (notice_cycle.size() <= notices || arm_cycle.size() <= arms
        || applied_cycle.size() == 0) begin
      check(0, "step notice, arm or step_o not seen");
      break;
    end
    arm_at = arm_cycle[arms];
    notice_at = notice_cycle[notices];
    applied_at = applied_cycle[applied_cycle.size()-1];
    $display("[%0d] step of %0d ns: notice %0d cycles before the load, step_o %0d cycles after the arm",
             cycle, delta_ns, arm_at + 9 - notice_at, applied_at - arm_at);
    check(notice_at < arm_at + 9 && applied_at >= arm_at + 10,
          "the step notice is not held across the arm");
    model_step(applied_at + 7, step_amount(delta_ns, 0));
    if (v < 2) begin
      rd(RegStatus, status);
      check(status[2], "not armed after a held step");
      wait_launches(5, 200_000);
      check_consecutive(t0, period, 60, $sformatf("held step of %0d ns", delta_ns));
      wr(RegCmd, 32'h4);
      wait_cycles(100);
    end else begin
      // The step leaves the next grid point more than 2^30 ns away and disarms at J - 4
      irq_bit(IrqStepDisarm, disarm_irq);
      rd(RegStatus, status);
      check(disarm_irq && !status[2],
            $sformatf("held backward step of 0.6 s: STEP_DISARM %0d, ARMED %0d", disarm_irq,
                      status[2]));
      check(has_cycle(armed_cycle, arm_at + 10), "arm before the rejected step not accepted");
      check(step_disarm_cycle.size() == 1 && step_disarm_cycle[0] == applied_at + 3,
            $sformatf("step_disarm in cycle %0d, step_o in cycle %0d",
                      (step_disarm_cycle.size() > 0) ? step_disarm_cycle[0] : -1, applied_at));
      check(armed_cycle[armed_cycle.size()-1] == applied_at + 2,
            $sformatf("armed until cycle %0d, step_o in cycle %0d", armed_cycle[armed_cycle.size()-1],
                      applied_at));
    end
  end
  check_lead_records(cycle);
  calibrate();
  wr(RegCtrl, 0);
  lead_watch = 0;
endtask

// In chirp mode a window counts as open until one hop after its last look-ahead bin
task automatic test_chirp_guard();
  int gaps[3] = '{800, 1300, 800};
  int modes[3] = '{1, 1, 0};
  lead_clear();
  lead_watch = 1;
  wr(RegSerLatency, ser_latency);
  for (int g = 0; g < 3; g++) begin
    tfix_t t0, now;
    longint last, access_cycle;
    int overlaps = 0;
    $display("[%0d] %s mode, next launch %0d cycles after the last one", cycle,
             modes[g] ? "chirp" : "gate", gaps[g]);
    wr(RegLaunchMode, modes[g]);
    set_config(10_000, 0, 32, 60, 32'h0010_0000);
    wr(RegCompBins, 16);
    wr(RegCtrl, 1);
    launch_dec.clear();
    window_lengths.delete();
    overlap_count = 0;
    arm_after(30_000, t0);
    wait_launches(2, 200_000);

    // Disarm after the launch and arm again with T0 a fixed number of cycles after it
    last = launch_dec.rise_cycle[launch_dec.rise_cycle.size()-1];
    wr(RegCmd, 32'h4);
    read_time(now, access_cycle);
    time_model.calibrate(access_cycle, now);
    t0 = ((time_model.at(last) + tfix_t'(gaps[g]) * time_model.addend) >>> 32) <<< 32;
    wr(RegT0SecLo, 32'((t0 >>> 32) / 64'd1_000_000_000));
    wr(RegT0SecHi, 32'(((t0 >>> 32) / 64'd1_000_000_000) >> 32));
    wr(RegT0Ns, 32'((t0 >>> 32) % 64'd1_000_000_000));
    wr(RegCmd, 32'h2);
    wait_cycles(3_000);
    overlaps = overlap_count;
    check(launch_dec.rise_cycle.size() >= 3, "no launch after the new arm");
    if (launch_dec.rise_cycle.size() >= 3) begin
      longint gap = launch_dec.rise_cycle[2] - launch_dec.rise_cycle[1];
      bit refuse = modes[g] && gap < 2 * (32 + 16 - 1 + 512);
      $display("[%0d] launches %0d cycles apart, %0d overlap events", cycle, gap, overlaps);
      check(overlaps == int'(refuse), $sformatf("%0d overlap events for launches %0d cycles apart",
                                                overlaps, gap));
      check(window_lengths.size() == (refuse ? 2 : 3),
            $sformatf("%0d windows for three launches", window_lengths.size()));
    end
    overlap_count = 0;
    wr(RegCmd, 32'h4);
    wr(RegCtrl, 0);
    wait_cycles(20_000);
  end
  wr(RegLaunchMode, 0);
  lead_watch = 0;
endtask

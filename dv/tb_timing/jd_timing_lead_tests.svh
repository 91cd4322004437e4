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
longint overlap_cycle[$];

// Windows at the capture output: lengths in cycles with the window bit set, and the c_0 of each
localparam int CaptureDelay = 5;
bit window_open;
bit sop_high;
longint window_cycles;
longint window_lengths[$];
longint window_start[$];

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
    if (u_dut.cap_events.win_overlap) overlap_cycle.push_back(cycle);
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
    if (u_dut.adc_beat.side.sop && !sop_high) window_start.push_back(cycle - CaptureDelay);
    sop_high = u_dut.adc_beat.side.sop;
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
  window_start.delete();
  window_open = 0;
  overlap_cycle.delete();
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

// First port cycle of the slot that holds a position, on the slot parity of a known slot start
function automatic longint slot_of(longint position, longint known_slot);
  longint start = position >>> 3;
  if (((start - known_slot) % 2) != 0) start--;
  return start;
endfunction

// Check that a launch has one frame with its launch time and grid index, or none when it was refused
function automatic void check_traced(int first_header, int launch, int grid_index, bit traced);
  tfix_t pin = pin_time(launch_dec.rise_cycle[launch], launch_dec.rise_bin[launch], ser_latency);
  int frames = 0;
  for (int h = first_header; h < header_index.size(); h++) begin
    if (header_time[h] == ((pin >>> 32) <<< 32) && header_index[h] == grid_index) frames++;
  end
  check(frames == int'(traced), $sformatf("launch %0d (grid point %0d): %0d frames, expected %0d", launch,
                                          grid_index, frames, traced));
endfunction

// In chirp mode a window counts as open until one hop after its last look-ahead bin. Each case disarms
// after the second launch and arms again with T0 placed so that the new run's first window starts a
// chosen number of cycles after the last one. The ARM needs T0 at least 4,096 ns ahead, so the window
// is long enough for that spacing to reach into the hop.
task automatic test_chirp_guard();
  localparam int GuardLength = 1024;
  localparam int GuardComp = 16;
  localparam int GuardChirp = 16;
  localparam int SlotBin = 5;
  localparam int OpenChirp = 2 * (GuardLength + GuardComp - 1 + 512);
  int spacings[3] = '{OpenChirp - 2, OpenChirp, OpenChirp - 2};
  bit modes[3] = '{1, 1, 0};
  bit refusals[3] = '{1, 0, 0};
  tfix_t period = tfix_t'(10_000) <<< 32;
  lead_watch = 1;
  wr(RegSerLatency, ser_latency);
  for (int g = 0; g < 3; g++) begin
    tfix_t t0, start_time;
    longint t0_ns, last_c0, target_c0, new_c0, open_end, position, start;
    logic [31:0] overlaps, launched, status;
    bit irq_overlap, irq_refused, refuse;
    int indices[$];
    int first_header, first_frame, gate, window;
    first_header = header_index.size();
    first_frame = frame_lengths.size();
    gate = modes[g] ? 16 * GuardChirp : 60;
    window = modes[g] ? GuardLength + GuardComp - 1 : GuardLength;
    $display("[%0d] %s mode, next window %0d cycles after the last one", cycle,
             modes[g] ? "chirp" : "gate", spacings[g]);

    // Run two launches of a first ARM
    lead_clear();
    wr(RegLaunchMode, modes[g]);
    set_config(10_000, 0, GuardLength, 60, 32'h0010_0000);
    wr(RegChirpBins, GuardChirp);
    wr(RegCompBins, GuardComp);
    wr(RegCtrl, 1);
    clear_irq();
    wr(RegCntWinOverlap, 0);
    wr(RegCntLaunched, 0);
    launch_dec.clear();
    arm_after(30_000, t0);
    wait_launches(2, 200_000);

    // Disarm after the second launch, once its window has opened
    wr(RegCmd, 32'h4);
    start = cycle;
    while (window_start.size() < 2 && cycle - start < 100) @(posedge clk);
    if (window_start.size() < 2 || port_cycle.size() < 2) begin
      check(0, $sformatf("%0d windows and %0d launch events after two launches", window_start.size(),
                         port_cycle.size()));
      break;
    end
    check_launch_grid(t0, period, 0, gate, indices);
    check(indices.size() == 2 && indices[0] == 0 && indices[1] == 1, "first run off its grid");
    for (int e = 0; e < 2; e++) begin
      longint edge_position = 8 * port_cycle[e] + port_bin[e];
      check(port_cycle[e] == launch_dec.rise_cycle[e] && port_bin[e] == launch_dec.rise_bin[e],
            $sformatf("launch event %0d in cycle %0d bin %0d, gate edge in cycle %0d bin %0d", e,
                      port_cycle[e], port_bin[e], launch_dec.rise_cycle[e], launch_dec.rise_bin[e]));
      check(edge_position >= 8 * window_start[e] && edge_position < 8 * window_start[e] + 16,
            $sformatf("launch %0d at position %0d, window from cycle %0d", e, edge_position,
                      window_start[e]));
    end

    // Arm again with the new window's start in bin SlotBin of the target slot
    last_c0 = window_start[1];
    target_c0 = last_c0 + spacings[g];
    position = 8 * target_c0 + SlotBin;
    start_time = pin_time(position >>> 3, int'(position & 7), ser_latency);
    t0_ns = longint'((start_time + NsUnit - 1) >>> 32);
    t0 = tfix_t'(t0_ns) <<< 32;
    wr(RegT0SecLo, 32'(t0_ns / 64'd1_000_000_000));
    wr(RegT0SecHi, 32'((t0_ns / 64'd1_000_000_000) >> 32));
    wr(RegT0Ns, 32'(t0_ns % 64'd1_000_000_000));
    wr(RegCmd, 32'h2);
    wait_cycles(30);
    rd(RegStatus, status);
    irq_bit(IrqArmRefused, irq_refused);
    check(status[2] && !irq_refused,
          $sformatf("second ARM with T0 %0d ns after the last launch: ARMED %0d, ARM_REFUSED %0d",
                    longint'((t0 - pin_time(port_cycle[1], port_bin[1], ser_latency)) >>> 32), status[2],
                    irq_refused));

    // Let the new run launch twice, then disarm and drain the traces
    wait_launches(4, 20_000);
    wr(RegCmd, 32'h4);
    wait_cycles(12_000);
    if (port_cycle.size() != 4 || launch_dec.rise_cycle.size() != 4) begin
      check(0, $sformatf("%0d launch events and %0d gate edges, expected 4", port_cycle.size(),
                         launch_dec.rise_cycle.size()));
      break;
    end

    // Decide the new run's first launch by the window rule
    new_c0 = slot_of(8 * port_cycle[2] + port_bin[2], last_c0);
    open_end = last_c0 + 2 * window + (modes[g] ? 2 * 512 : 0);
    refuse = new_c0 < open_end || port_cycle[2] < last_c0;
    $display("[%0d] window slots %0d and %0d, %0d cycles apart, open to %0d: %s", cycle, last_c0, new_c0,
             new_c0 - last_c0, open_end, refuse ? "refused" : "accepted");
    check(new_c0 == target_c0, $sformatf("new window at cycle %0d, placed for %0d", new_c0, target_c0));
    check(refuse == refusals[g], $sformatf("the window rule gives %0d refusals, the case wants %0d",
                                           refuse, refusals[g]));

    // Check the launches, the overlap event and the windows
    check_launch_grid(t0, period, 2, gate, indices);
    check(indices.size() == 2 && indices[0] == 0 && indices[1] == 1, "second run off its grid");
    check(overlap_cycle.size() == int'(refuse),
          $sformatf("%0d win_overlap events, expected %0d", overlap_cycle.size(), refuse));
    if (refuse && overlap_cycle.size() > 0) begin
      check(overlap_cycle[0] == new_c0 + 4,
            $sformatf("win_overlap in cycle %0d, expected c_0 + 4 = %0d", overlap_cycle[0], new_c0 + 4));
    end
    check(window_start.size() == 4 - int'(refuse),
          $sformatf("%0d windows for four launches, %0d refused", window_start.size(), refuse));
    for (int e = 2; e < 4; e++) begin
      longint slot = slot_of(8 * port_cycle[e] + port_bin[e], last_c0);
      bit opens = e == 3 || !refuse;
      check(has_cycle(window_start, slot) == opens,
            $sformatf("launch %0d: window at cycle %0d seen %0d, expected %0d", e, slot,
                      has_cycle(window_start, slot), opens));
    end
    foreach (window_lengths[w]) begin
      check(window_lengths[w] == 2 * window,
            $sformatf("window %0d held %0d cycles, expected %0d bins", w, window_lengths[w], window));
    end

    // Check the counter, the interrupt and the traces
    rd(RegCntWinOverlap, overlaps);
    rd(RegCntLaunched, launched);
    irq_bit(IrqWinOverlap, irq_overlap);
    $display("[%0d] CNT_WIN_OVERLAP %0d, IRQ WIN_OVERLAP %0d, CNT_LAUNCHED %0d, %0d frames", cycle,
             overlaps, irq_overlap, launched, frame_lengths.size() - first_frame);
    check(overlaps == 32'(refuse) && irq_overlap == refuse,
          $sformatf("CNT_WIN_OVERLAP %0d and IRQ WIN_OVERLAP %0d, expected %0d", overlaps, irq_overlap,
                    refuse));
    check(launched == 4, $sformatf("CNT_LAUNCHED %0d, expected 4", launched));
    for (int e = 0; e < 4; e++) check_traced(first_header, e, e % 2, e != 2 || !refuse);
    check(frame_lengths.size() - first_frame == 4 - int'(refuse),
          $sformatf("%0d frames, expected %0d", frame_lengths.size() - first_frame, 4 - int'(refuse)));
    for (int f = first_frame; f < frame_lengths.size(); f++) begin
      check(frame_lengths[f] == 3 + GuardLength / 8 + 1,
            $sformatf("frame %0d has %0d beats", f, frame_lengths[f]));
    end
    check_lead_records(cycle);
    wr(RegCtrl, 0);
    wait_cycles(20_000);
  end
  wr(RegLaunchMode, 0);
  lead_watch = 0;
endtask

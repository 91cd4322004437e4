// ADDEND write tests

// Cycles from the access cycle of an ADDEND or REF_INTERVAL write on a free time base to cycle J of its
// resynchronization
localparam int AddendToJ = 68;
localparam int IntervalToJ = 65;
localparam tfix_t FracMask = tfix_t'(64'hFFFF_FFFF);

// Record of every cycle from addend_base on
bit addend_trace;
longint addend_base;
tfix_t obs_time[$];
tfix_t obs_phase[$];
tfix_t obs_addend[$];
logic [7:0] obs_word[$];
bit obs_busy[$];

// Addend at the start of the record and every ADDEND write taken since
tfix_t first_addend;
longint write_access[$];
tfix_t write_addend[$];

// Interval that applies from each cycle J, and STEP_BUSY ranges beside those of the ADDEND writes
longint interval_j[$];
longint interval_value[$];
longint busy_first[$];
longint busy_last[$];

// Cycles in which the port differs from the model
longint mismatch_cycles[$];

// Model of every recorded cycle
tfix_t model_time[$];
tfix_t model_regs[$];
tfix_t model_lead[$];
bit model_busy[$];
longint model_interval[$];

// Totals of the PPS checks
int pps_edges;
int pps_pending;
int pps_boundaries;
int pps_twice;
int pps_unmarked;
longint pps_bins;

always @(posedge clk) begin
  if (addend_trace) begin
    obs_time.push_back(tfix_from(u_dut.u_time_base.time_o.sec, u_dut.u_time_base.time_o.ns,
                                 u_dut.u_time_base.time_o.frac));
    obs_phase.push_back((tfix_t'(u_dut.u_time_base.ref_phase_ns_o) <<< 32)
                        + tfix_t'(u_dut.u_time_base.ref_phase_frac_o));
    obs_addend.push_back((tfix_t'(u_dut.u_time_base.tb_regs_i.addend.ns) <<< 32)
                         + tfix_t'(u_dut.u_time_base.tb_regs_i.addend.frac));
    obs_word.push_back(pps_out);
    obs_busy.push_back(u_dut.u_time_base.step_busy_o);
  end
end

function automatic tfix_t port_time();
  return tfix_from(u_dut.u_time_base.time_o.sec, u_dut.u_time_base.time_o.ns, u_dut.u_time_base.time_o.frac);
endfunction

function automatic tfix_t addend_of(logic [31:0] ns, logic [31:0] frac);
  return (tfix_t'(ns) <<< 32) + tfix_t'(frac);
endfunction

function automatic tfix_t current_addend();
  return write_addend.size() > 0 ? write_addend[write_addend.size() - 1] : first_addend;
endfunction

// Empty the record and the writes noted for its model
function automatic void clear_record(tfix_t addend);
  obs_time.delete();
  obs_phase.delete();
  obs_addend.delete();
  obs_word.delete();
  obs_busy.delete();
  write_access.delete();
  write_addend.delete();
  interval_j.delete();
  interval_value.delete();
  busy_first.delete();
  busy_last.delete();
  mismatch_cycles.delete();
  first_addend = addend;
endfunction

// Start the record in the cycle of the next falling edge
task automatic start_record(tfix_t addend);
  @(negedge clk);
  clear_record(addend);
  addend_base = cycle;
  addend_trace = 1;
  @(negedge clk);
endtask

task automatic stop_record();
  @(negedge clk);
  addend_trace = 0;
endtask

// Poll STATUS until STEP_BUSY reads 0
// STEP_BUSY rises only in a + 5 after an ADDEND write, so call this at least five cycles after one.
task automatic wait_step_free(string what);
  logic [31:0] status;
  int polls = 0;
  do begin
    rd(RegStatus, status);
    polls++;
  end while (status[StatusStepBusy] && polls < 200);
  check(!status[StatusStepBusy], $sformatf("%s: STEP_BUSY still 1 after %0d reads", what, polls));
endtask

// Write ADDEND_NS or ADDEND_FRAC with its access phase in cycle access_target
task automatic addend_write(logic [11:0] addr, logic [31:0] value, longint access_target, string what);
  logic [31:0] rdata;
  bit err;
  longint access;
  tfix_t prior = current_addend();
  tfix_t after = (addr == RegLoopAddendNs) ? (tfix_t'(value) <<< 32) + (prior & FracMask)
                                          : ((prior >>> 32) <<< 32) + tfix_t'(value);
  check(cycle <= access_target - 3, $sformatf("%s: access cycle %0d planned too late", what, access_target));
  wait_until(access_target - 2);
  apb(1, addr, value, rdata, err, access);
  check(access == access_target, $sformatf("%s: access in cycle %0d, planned %0d", what, access, access_target));
  check(!err, $sformatf("%s: ADDEND write answered PSLVERR", what));
  if (!err) begin
    write_access.push_back(access);
    write_addend.push_back(after);
  end
endtask

// Build the model from the first recorded time and the writes
function automatic void build_model();
  int n = obs_time.size();
  int on_regs = 0;
  int on_lead = 0;
  int busy_from = 0;
  tfix_t regs = first_addend;
  tfix_t lead = first_addend;
  model_time.delete();
  model_regs.delete();
  model_lead.delete();
  model_busy.delete();

  // Addend on tb_regs_i from a + 1, PPS lead from J, busy from a + 5 to J - 1
  for (int i = 0; i < n; i++) begin
    longint c = addend_base + i;
    bit busy = 0;
    while (on_regs < write_access.size() && write_access[on_regs] + 1 <= c) regs = write_addend[on_regs++];
    while (on_lead < write_access.size() && write_access[on_lead] + AddendToJ <= c) lead = write_addend[on_lead++];
    while (busy_from < write_access.size() && write_access[busy_from] + AddendToJ - 1 < c) busy_from++;
    if (busy_from < write_access.size() && write_access[busy_from] + 5 <= c) busy = 1;
    foreach (busy_first[k]) if (c >= busy_first[k] && c <= busy_last[k]) busy = 1;
    model_regs.push_back(regs);
    model_lead.push_back(lead);
    model_busy.push_back(busy);
  end

  // Count with the addend of three cycles before, which is the first addend before the record
  model_time.push_back(obs_time[0]);
  for (int i = 1; i < n; i++) begin
    tfix_t step = (i - 4 >= 0) ? model_regs[i-4] : first_addend;
    model_time.push_back(model_time[i-1] + step);
  end
endfunction

// Fill the interval of every recorded cycle, from start_ns and the cycles J of the REF_INTERVAL writes
// An interval of 0 stands for the cycles before the first resynchronization after reset.
function automatic void fill_intervals(longint start_ns);
  int k = 0;
  longint value = start_ns;
  model_interval.delete();
  for (int i = 0; i < obs_time.size(); i++) begin
    while (k < interval_j.size() && interval_j[k] <= addend_base + i) value = interval_value[k++];
    model_interval.push_back(value);
  end
endfunction

// Compare time, addend, STEP_BUSY and reference phase with the model in every recorded cycle
function automatic void check_record(longint interval_ns, string what);
  int bad_time = 0;
  int bad_regs = 0;
  int bad_busy = 0;
  int bad_phase = 0;
  fill_intervals(interval_ns);
  for (int i = 0; i < obs_time.size(); i++) begin
    longint c = addend_base + i;
    tfix_t phase = model_interval[i] == 0 ? 0 : model_time[i] % (tfix_t'(model_interval[i]) <<< 32);
    if (obs_time[i] != model_time[i] || obs_busy[i] != model_busy[i] || obs_phase[i] != phase) mismatch_cycles.push_back(c);
    if (obs_time[i] != model_time[i]) begin
      if (bad_time < 4) check(0, $sformatf("%s: time %s in cycle %0d, model %s", what, tfix_str(obs_time[i]), c,
                                           tfix_str(model_time[i])));
      bad_time++;
    end
    if (obs_addend[i] != model_regs[i]) begin
      if (bad_regs < 4) check(0, $sformatf("%s: addend %s on tb_regs_i in cycle %0d, model %s", what,
                                           tfix_str(obs_addend[i]), c, tfix_str(model_regs[i])));
      bad_regs++;
    end
    if (obs_busy[i] != model_busy[i]) begin
      if (bad_busy < 4) check(0, $sformatf("%s: step_busy_o %0d in cycle %0d, model %0d", what, obs_busy[i], c,
                                           model_busy[i]));
      bad_busy++;
    end
    if (obs_phase[i] != phase) begin
      if (bad_phase < 8) check(0, $sformatf("%s: ref_phase %s in cycle %0d, T(c) %s mod %0d ns is %s", what,
                                            tfix_str(obs_phase[i]), c, tfix_str(model_time[i]), model_interval[i],
                                            tfix_str(phase)));
      bad_phase++;
    end
  end
  check(bad_time + bad_regs + bad_busy + bad_phase == 0,
        $sformatf("%s: %0d cycles differ in time, %0d in the addend, %0d in STEP_BUSY, %0d in ref_phase", what,
                  bad_time, bad_regs, bad_busy, bad_phase));
  $display("[%0d] %s: time, addend, STEP_BUSY and ref_phase compared in %0d cycles (%0d to %0d)", cycle, what,
           obs_time.size(), addend_base, addend_base + obs_time.size() - 1);
endfunction

// Recorded PPS bin at port position p, 8 per cycle
function automatic bit pps_bit(longint p);
  int index = int'(p / 8 - addend_base);
  int slot = int'(p % 8);
  logic [7:0] word;
  word = obs_word[index];
  return word[slot];
endfunction

// Nearest cycle J of a write to cycle c
function automatic longint nearest_j(longint c);
  longint best = -1;
  foreach (write_access[k]) begin
    longint j = write_access[k] + AddendToJ;
    if (best < 0 || (j > c ? j - c : c - j) < (best > c ? best - c : c - best)) best = j;
  end
  foreach (interval_j[k]) begin
    longint j = interval_j[k];
    if (best < 0 || (j > c ? j - c : c - j) < (best > c ? best - c : c - best)) best = j;
  end
  return best;
endfunction

function automatic bit is_write_j(longint c);
  foreach (write_access[k]) if (write_access[k] + AddendToJ == c) return 1;
  return 0;
endfunction

// Word c lies from a + 5 to J - 1 of a write, where the PPS keeps the old lead
function automatic bit in_transition(longint c);
  foreach (write_access[k]) if (c >= write_access[k] + 5 && c < write_access[k] + AddendToJ) return 1;
  return 0;
endfunction

function automatic string from_write(longint c, longint a);
  return c >= a ? $sformatf("a + %0d", c - a) : $sformatf("a - %0d", a - c);
endfunction

// Check the PPS words from first to last against the placement rules
// Word c holds the boundaries from T(c-2) + lead to below T(c-2) + lead + A_c, with A_c = T(c-1) - T(c-2) and bins
// of A_c/8. The lead is (16 + SER_LATENCY) * P/8 rounded up, where P is the addend of the last write whose J is at
// or before c. With one addend this is the main rule, and until J of a write it is the rule for the old lead.
// The boundaries are the multiples of the interval that applies in cycle c, which changes in the cycle J of a
// REF_INTERVAL write.
function automatic void check_pps(longint first, longint last, int ser_lat, int width, longint interval_ns,
                                  string what);
  longint edge_pos[$];
  longint edge_ns[$];
  longint marks[longint];
  longint first_mark[longint];
  longint last_mark[longint];
  longint jump_cycle[longint];
  int jumps = 0;
  tfix_t prev_high = 0;
  longint observed[$];
  longint last_cycle = addend_base + obs_word.size() - 1;
  longint low_ns = -1;
  longint high_ns = -1;
  int boundaries = 0;
  int missing = 0;
  int unexpected = 0;
  int bad_bins = 0;
  int twice = 0;
  int unmarked = 0;
  int e = 0;
  int checked = 0;
  int pending = 0;
  check(first - 2 >= addend_base && last + 8 <= last_cycle,
        $sformatf("%s: PPS window %0d to %0d outside the record", what, first, last));
  fill_intervals(interval_ns);

  // Place every boundary by the model
  // The words tile the time without gap or overlap except where the lead changes. Note the boundaries
  // that such a change leaves out or covers twice, and the cycle of the change.
  for (longint c = first; c <= last_cycle; c++) begin
    int i = int'(c - addend_base);
    tfix_t interval = tfix_t'(model_interval[i]) <<< 32;
    tfix_t step = model_time[i-1] - model_time[i-2];
    tfix_t lead = (tfix_t'(16 + ser_lat) * model_lead[i] + 7) >>> 3;
    tfix_t low = model_time[i-2] + lead;
    tfix_t boundary = ((low + interval - 1) / interval) * interval;
    check(model_interval[i] > 0, $sformatf("%s: PPS word %0d checked before the first resynchronization", what, c));
    if (model_interval[i] <= 0) return;
    if (c > first && c <= last && low != prev_high) begin
      tfix_t from = low < prev_high ? low : prev_high;
      tfix_t to = low < prev_high ? prev_high : low;
      jumps++;
      check(is_write_j(c), $sformatf("%s: model changes the PPS lead in cycle %0d, which is no cycle J", what, c));
      for (tfix_t b = ((from + interval - 1) / interval) * interval; b < to; b += interval) begin
        jump_cycle[longint'(b >>> 32)] = c;
      end
    end
    prev_high = low + step;
    if (boundary < low + step) begin
      longint ns = longint'(boundary >>> 32);
      edge_pos.push_back(8 * c + longint'((8 * (boundary - low)) / step));
      edge_ns.push_back(ns);
      if (c <= last) begin
        marks[ns] = marks.exists(ns) ? marks[ns] + 1 : 1;
        if (!first_mark.exists(ns)) first_mark[ns] = c;
        last_mark[ns] = c;
      end
    end
  end
  check(edge_pos.size() > 0, $sformatf("%s: no boundary in the PPS window", what));
  if (edge_pos.size() == 0) return;

  // Rising edges on the port
  for (longint p = 8 * first; p < 8 * (last + 1); p++) begin
    bit now = pps_bit(p);
    bit prior = pps_bit(p - 1);
    if (now && !prior) observed.push_back(p);
  end

  // Match the edges in order
  begin
    int o = 0;
    while (e < edge_pos.size() && edge_pos[e] < 8 * (last + 1) || o < observed.size()) begin
      bit have_e = e < edge_pos.size() && edge_pos[e] < 8 * (last + 1);
      if (have_e && o < observed.size() && edge_pos[e] == observed[o]) begin
        checked++;
        if (in_transition(edge_pos[e] / 8)) pending++;
        e++;
        o++;
      end else if (have_e && (o >= observed.size() || edge_pos[e] < observed[o])) begin
        if (missing < 6) check(0, $sformatf("%s: no PPS edge for boundary %0d ns in cycle %0d bin %0d (J nearest %0d)",
                                            what, edge_ns[e], edge_pos[e] / 8, edge_pos[e] % 8,
                                            nearest_j(edge_pos[e] / 8)));
        mismatch_cycles.push_back(edge_pos[e] / 8);
        missing++;
        e++;
      end else begin
        if (unexpected < 6) check(0, $sformatf("%s: PPS edge in cycle %0d bin %0d that no rule places (J nearest %0d)",
                                               what, observed[o] / 8, observed[o] % 8, nearest_j(observed[o] / 8)));
        mismatch_cycles.push_back(observed[o] / 8);
        unexpected++;
        o++;
      end
    end
  end

  // Compare every bin from the one before the first edge: high for the width, low before the next edge
  begin
    int k = 0;
    for (longint p = edge_pos[0] - 1; p < 8 * (last + 1); p++) begin
      bit expected, seen;
      longint stop;
      while (k + 1 < edge_pos.size() && edge_pos[k+1] <= p) k++;
      stop = edge_pos[k] + width;
      if (k + 1 < edge_pos.size() && edge_pos[k+1] - 1 < stop) stop = edge_pos[k+1] - 1;
      expected = p >= edge_pos[k] && p < stop;
      seen = pps_bit(p);
      if (expected != seen) begin
        if (bad_bins < 6) check(0, $sformatf("%s: PPS bin %0d of cycle %0d is %0d, expected %0d (edge in cycle %0d bin %0d)",
                                             what, p % 8, p / 8, seen, expected, edge_pos[k] / 8, edge_pos[k] % 8));
        mismatch_cycles.push_back(p / 8);
        bad_bins++;
      end
      pps_bins++;
    end
  end

  // Boundaries marked twice or not at all, which the rules give only where the lead changes in a cycle J
  // Walk each stretch of one interval on its own, because a REF_INTERVAL change starts another grid in its J.
  begin
    longint from_cycle = first;
    while (from_cycle <= last) begin
      longint to_cycle = last;
      longint step_ns = model_interval[from_cycle - addend_base];
      longint low_mark = -1;
      longint high_mark = -1;
      foreach (interval_j[k]) if (interval_j[k] > from_cycle && interval_j[k] - 1 < to_cycle) to_cycle = interval_j[k] - 1;
      foreach (edge_pos[k]) begin
        longint c = edge_pos[k] / 8;
        if (c >= from_cycle && c <= to_cycle) begin
          if (low_mark < 0) low_mark = edge_ns[k];
          if (edge_ns[k] > high_mark) high_mark = edge_ns[k];
        end
      end
      if (low_mark >= 0) begin
        if (low_ns < 0 || low_mark < low_ns) low_ns = low_mark;
        if (high_mark > high_ns) high_ns = high_mark;
      end
      for (longint b = low_mark; low_mark >= 0 && b <= high_mark; b += step_ns) begin
        longint count = marks.exists(b) ? marks[b] : 0;
        longint at_j = jump_cycle.exists(b) ? jump_cycle[b] : -1;
        boundaries++;
        if (count == 1) continue;
        if (count == 0) begin
          unmarked++;
          $display("[%0d] %s: boundary %0d ns not marked, lead changed in J = %0d", cycle, what, b, at_j);
        end else begin
          twice++;
          $display("[%0d] %s: boundary %0d ns marked in the words of J - %0d and J + %0d, lead changed in J = %0d",
                   cycle, what, b, at_j - first_mark[b], last_mark[b] - at_j, at_j);
        end
        check(count <= 2 && at_j >= 0,
              $sformatf("%s: model marks boundary %0d ns %0d times away from a cycle J", what, b, count));
      end
      from_cycle = to_cycle + 1;
    end
  end

  check(missing + unexpected + bad_bins == 0,
        $sformatf("%s: %0d PPS edges missing, %0d unexpected, %0d bins wrong", what, missing, unexpected, bad_bins));
  pps_edges += checked;
  pps_pending += pending;
  pps_boundaries += boundaries;
  pps_twice += twice;
  pps_unmarked += unmarked;
  $display("[%0d] %s: %0d PPS edges placed as the rules give (%0d in words a + 5 to J - 1), %0d boundaries (%0d ns to %0d ns), %0d marked twice, %0d unmarked, %0d lead changes, cycles %0d to %0d",
           cycle, what, checked, pending, boundaries, low_ns, high_ns, twice, unmarked, jumps, first, last);
endfunction

// Step the time so that T reaches target in the cycle ahead cycles from now, and return that cycle
task automatic aim_time(tfix_t target, longint ahead, output longint target_cycle);
  longint now_cycle;
  tfix_t now_time, delta;
  logic [31:0] rdata;
  bit err;
  longint access;
  @(negedge clk);
  now_cycle = cycle;
  now_time = port_time();
  delta = target - now_time - tfix_t'(ahead) * current_addend();
  check(delta > 0, $sformatf("aim at %s: step %s not forward", tfix_str(target), tfix_str(delta)));
  set_step(longint'(delta >>> 32), 32'(delta & FracMask));
  apb(1, RegCmd, 32'h8, rdata, err, access);
  check(!err, "CMD.STEP answered PSLVERR");
  check(access + 1 + StepCycles + 100 < now_cycle + ahead,
        $sformatf("step in cycle %0d too close to the target cycle %0d", access + 1 + StepCycles, now_cycle + ahead));
  target_cycle = now_cycle + ahead;
  $display("[%0d] step of %s taken in access cycle %0d, T reaches %s in cycle %0d", cycle, tfix_str(delta), access,
           tfix_str(target), target_cycle);
  wait_until(access + 1 + StepCycles + 10);
endtask

// One ADDEND write at a given time, checked from before the write to well after its J
task automatic addend_case(string what, logic [31:0] start_ns, int ser_lat, int width, tfix_t target,
                           longint ahead, logic [11:0] addr, logic [31:0] value, tfix_t boundary);
  longint a;
  longint passed = -1;
  longint edge_cycle = -1;
  tfix_t after;
  first_addend = Addend;
  write_access.delete();
  write_addend.delete();

  // Set the addend, interval, latency and width
  if (start_ns != 1) begin
    wr(RegLoopAddendNs, start_ns);
    first_addend = (tfix_t'(start_ns) <<< 32) + (Addend & FracMask);
    wait_cycles(8);
    wait_step_free(what);
  end
  wr(RegRefInterval, 1_000);
  wr(RegSerLatency, ser_lat);
  wr(RegPpsWidth, width);
  wait_cycles(200);
  wait_step_free(what);

  // Step so that T meets the stated value, then record
  aim_time(target, ahead, a);
  start_record(first_addend);
  addend_write(addr, value, a, what);
  after = current_addend();
  $display("[%0d] %s: addend %s to %s written in access cycle %0d", cycle, what, tfix_str(first_addend),
           tfix_str(after), a);
  wait_until(a + AddendToJ + longint'((tfix_t'(10_000) <<< 32) / after));
  stop_record();

  // Check the record
  build_model();
  check(model_time[a - addend_base] == target && obs_time[a - addend_base] == target,
        $sformatf("%s: T(a) is %s, expected %s", what, tfix_str(obs_time[a - addend_base]), tfix_str(target)));
  for (longint c = a; c < addend_base + obs_time.size(); c++) begin
    if (passed < 0 && obs_time[c - addend_base] >= boundary) passed = c;
  end
  $display("[%0d] %s: T(a) = %s, the time passes %s in %s", cycle, what, tfix_str(obs_time[a - addend_base]),
           tfix_str(boundary), from_write(passed, a));
  check_record(1_000, what);
  check_pps(addend_base + 64, addend_base + obs_word.size() - 40, ser_lat, width, 1_000, what);

  // Show the word in which the model places the boundary of the case
  for (longint c = a - 20; c < a + 20; c++) begin
    int i = int'(c - addend_base);
    tfix_t lead = (tfix_t'(16 + ser_lat) * model_lead[i] + 7) >>> 3;
    tfix_t low = model_time[i-2] + lead;
    if (boundary >= low && boundary < low + model_time[i-1] - model_time[i-2]) edge_cycle = c;
  end
  $display("[%0d] %s: the rules place the edge of %s in the word of %s, J is a + %0d", cycle, what,
           tfix_str(boundary), from_write(edge_cycle, a), AddendToJ);
endtask

// Case of a write just before the time passes a boundary
task automatic test_addend_write_phase();
  pps_edges = 0;
  pps_pending = 0;
  pps_boundaries = 0;
  pps_twice = 0;
  pps_unmarked = 0;
  pps_bins = 0;
  addend_case("addend_write_phase", 4, 114, 50, (tfix_t'(19_969) <<< 32) + tfix_t'(64'h6000_0000), 3_000,
              RegLoopAddendNs, 2, tfix_t'(20_000) <<< 32);
endtask

// Case of a write just before a PPS edge is placed
task automatic test_addend_write_edge();
  pps_edges = 0;
  pps_pending = 0;
  pps_boundaries = 0;
  pps_twice = 0;
  pps_unmarked = 0;
  pps_bins = 0;
  addend_case("addend_write_edge", 1, 192, 8, (tfix_t'(723_940) <<< 32) + tfix_t'(64'h1000_0000), 5_000,
              RegLoopAddendFrac, 32'hD000_0000, tfix_t'(724_000) <<< 32);
endtask

// Plan the access cycle of the next toggle write from the time on the port
function automatic longint plan_write(int kind, longint earliest, tfix_t addend, int ser_lat, tfix_t interval);
  longint now_cycle = cycle;
  tfix_t now_time = port_time();
  longint cycles_per_interval = longint'(interval / addend) + 1;
  tfix_t lead = (tfix_t'(16 + ser_lat) * addend + 7) >>> 3;
  tfix_t boundary = ((now_time + interval - 1) / interval) * interval;
  case (kind)
    // Anywhere in the interval
    0: return earliest + longint'($urandom_range(0, 32'(cycles_per_interval - 1)));

    // The time passes a boundary k cycles after the write
    1: begin
      int k = $urandom_range(0, 12);
      while (1) begin
        longint passed = now_cycle + longint'((boundary - now_time + addend - 1) / addend);
        if (passed - k >= earliest) return passed - k;
        boundary += interval;
      end
    end

    // The edge of a boundary is due k cycles after the write, next to the write or next to its J
    default: begin
      int k = (kind == 2) ? int'($urandom_range(0, 28)) - 4 : AddendToJ + int'($urandom_range(0, 80)) - 40;
      while (1) begin
        longint due = now_cycle + 2 + longint'((boundary - lead - now_time) / addend);
        if (boundary - lead >= now_time && due - k >= earliest) return due - k;
        boundary += interval;
      end
    end
  endcase
endfunction

// Many ADDEND writes between two values at random phases of the interval
task automatic test_addend_write_toggle();
  localparam int Pairs = 3;
  localparam int WritesPerPair = 500;
  logic [31:0] pair_ns[Pairs][2] = '{'{4, 2}, '{7, 1}, '{1, 1}};
  logic [31:0] pair_frac[Pairs] = '{32'hE000_0000, 32'h1000_0000, 32'h6000_0000};
  int pair_lat[Pairs] = '{114, 192, 37};
  int pair_width[Pairs] = '{8, 200, 40};
  tfix_t interval = tfix_t'(1_000) <<< 32;
  int writes = 0;
  int kinds[5] = '{0, 0, 0, 0, 0};
  longint cycles = 0;
  pps_edges = 0;
  pps_pending = 0;
  pps_boundaries = 0;
  pps_twice = 0;
  pps_unmarked = 0;
  pps_bins = 0;
  first_addend = Addend;
  write_access.delete();
  write_addend.delete();
  wr(RegRefInterval, 1_000);

  for (int p = 0; p < Pairs; p++) begin
    string what = $sformatf("addend_write_toggle pair %0d", p);
    tfix_t values[2];
    tfix_t now_addend = current_addend();
    values[0] = addend_of(pair_ns[p][0], pair_frac[p]);
    values[1] = (p == 2) ? addend_of(1, 32'hE000_0000) : addend_of(pair_ns[p][1], pair_frac[p]);

    // Move to the first value of the pair, one register at a time
    wait_step_free(what);
    if (32'(now_addend >>> 32) != pair_ns[p][0]) begin
      wr(RegLoopAddendNs, pair_ns[p][0]);
      wait_cycles(8);
      wait_step_free(what);
    end
    if (32'(now_addend & FracMask) != pair_frac[p]) begin
      wr(RegLoopAddendFrac, pair_frac[p]);
      wait_cycles(8);
      wait_step_free(what);
    end
    wr(RegSerLatency, pair_lat[p]);
    wr(RegPpsWidth, pair_width[p]);
    wait_cycles(200);
    wait_step_free(what);
    start_record(values[0]);
    $display("[%0d] %s: %s and %s, SER_LATENCY %0d, PPS_WIDTH %0d", cycle, what, tfix_str(values[0]),
             tfix_str(values[1]), pair_lat[p], pair_width[p]);

    // Toggle
    for (int w = 0; w < WritesPerPair; w++) begin
      int kind = $urandom_range(0, 9);
      tfix_t next = values[(w + 1) % 2];
      logic [11:0] addr = (p == 2) ? RegLoopAddendFrac : RegLoopAddendNs;
      logic [31:0] value = (p == 2) ? 32'(next & FracMask) : 32'(next >>> 32);
      longint a;
      if (kind == 0 && write_access.size() > 0) begin
        // Set up in the first cycle that STEP_BUSY allows
        a = write_access[write_access.size() - 1] + AddendToJ + 1;
        kinds[4]++;
      end else begin
        if (write_access.size() > 0) wait_until(write_access[write_access.size() - 1] + AddendToJ - 6);
        wait_step_free(what);
        kind = kind <= 2 ? 0 : kind <= 4 ? 1 : kind <= 7 ? 2 : 3;
        kinds[kind]++;
        a = plan_write(kind, cycle + 3, current_addend(), pair_lat[p], interval);
      end
      addend_write(addr, value, a, what);
      if ((w + 1) % 100 == 0) $display("[%0d] %s: %0d writes taken", cycle, what, write_access.size());
    end
    writes += write_access.size();
    wait_until(write_access[write_access.size() - 1] + AddendToJ + 1_200);
    stop_record();

    // Check the pair's record
    build_model();
    check_record(1_000, what);
    check_pps(addend_base + 64, addend_base + obs_word.size() - 40, pair_lat[p], pair_width[p], 1_000, what);
    cycles += obs_word.size();
  end
  $display("[%0d] addend_write_toggle: %0d writes (%0d anywhere, %0d before the time passes a boundary, %0d before an edge, %0d with an edge due near J, %0d at the first free cycle)",
           cycle, writes, kinds[0], kinds[1], kinds[2], kinds[3], kinds[4]);
  $display("[%0d] addend_write_toggle: %0d cycles recorded, %0d PPS edges (%0d in words a + 5 to J - 1), %0d boundaries, %0d marked twice, %0d unmarked, %0d bins",
           cycle, cycles, pps_edges, pps_pending, pps_boundaries, pps_twice, pps_unmarked, pps_bins);
  check(writes >= 1_500, $sformatf("only %0d ADDEND writes", writes));
endtask

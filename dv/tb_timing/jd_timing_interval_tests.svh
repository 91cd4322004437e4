// REF_INTERVAL write tests

// Addend last written by interval_setup
tfix_t setup_addend;

function automatic void clear_pps_totals();
  pps_edges = 0;
  pps_pending = 0;
  pps_boundaries = 0;
  pps_twice = 0;
  pps_unmarked = 0;
  pps_bins = 0;
endfunction

// Set the addend, SER_LATENCY, PPS_WIDTH and REF_INTERVAL, then wait until the time base is free
task automatic interval_setup(tfix_t addend, int ser_lat, int width, longint interval_ns, string what);
  wait_step_free(what);
  if ((addend >>> 32) != (setup_addend >>> 32)) begin
    wr(RegLoopAddendNs, 32'(addend >>> 32));
    wait_cycles(8);
    wait_step_free(what);
  end
  if ((addend & FracMask) != (setup_addend & FracMask)) begin
    wr(RegLoopAddendFrac, 32'(addend & FracMask));
    wait_cycles(8);
    wait_step_free(what);
  end
  setup_addend = addend;
  wr(RegSerLatency, ser_lat);
  wr(RegPpsWidth, width);
  wr(RegRefInterval, 32'(interval_ns));
  wait_cycles(200);
  wait_step_free(what);
endtask

// Write REF_INTERVAL with its access phase in cycle access_target and note its cycle J
// On a free time base the resynchronization starts in a + 1, so STEP_BUSY is 1 from a + 2 to J - 1.
task automatic interval_write(longint value, longint access_target, string what);
  logic [31:0] rdata;
  bit err;
  longint access;
  check(cycle <= access_target - 3, $sformatf("%s: access cycle %0d planned too late", what, access_target));
  wait_until(access_target - 2);
  apb(1, RegRefInterval, 32'(value), rdata, err, access);
  check(access == access_target, $sformatf("%s: access in cycle %0d, planned %0d", what, access, access_target));
  check(!err, $sformatf("%s: REF_INTERVAL write answered PSLVERR", what));
  if (!err) begin
    interval_j.push_back(access + IntervalToJ);
    interval_value.push_back(value);
    busy_first.push_back(access + 2);
    busy_last.push_back(access + IntervalToJ - 1);
  end
endtask

// Rising PPS edges recorded from word first to word last, as positions of 8 bins per cycle
function automatic void recorded_edges(longint first, longint last, output longint positions[$]);
  positions.delete();
  for (longint p = 8 * first; p < 8 * (last + 1); p++) if (pps_bit(p) && !pps_bit(p - 1)) positions.push_back(p);
endfunction

// Word of the first boundary of interval_ns at or after cycle j, by the model of the record
function automatic longint first_edge_word(longint j, int ser_lat, longint interval_ns);
  tfix_t interval = tfix_t'(interval_ns) <<< 32;
  for (longint c = j; c < addend_base + obs_time.size(); c++) begin
    int i = int'(c - addend_base);
    tfix_t lead = (tfix_t'(16 + ser_lat) * model_lead[i] + 7) >>> 3;
    tfix_t low = model_time[i-2] + lead;
    tfix_t boundary = ((low + interval - 1) / interval) * interval;
    if (boundary < low + model_time[i-1] - model_time[i-2]) return c;
  end
  return -1;
endfunction

// First cycle from j - 2 on in which the time has reached a boundary of interval_ns that it had not reached in
// cycle j - 3
function automatic longint first_crossing(longint j, longint interval_ns);
  tfix_t interval = tfix_t'(interval_ns) <<< 32;
  int i = int'(j - 3 - addend_base);
  tfix_t boundary = (model_time[i] / interval + 1) * interval;
  for (longint c = j - 2; c < addend_base + obs_time.size(); c++) begin
    if (model_time[c - addend_base] >= boundary) return c;
  end
  return -1;
endfunction

// The case of the report: REF_INTERVAL from 1,000 to 1,250 ns, with the edge of 13,750 ns in the word of J
task automatic test_ref_interval_write();
  string what = "ref_interval_write";
  tfix_t addend = addend_of(2, 32'hAC2A_E603);
  // 13,501.572 ns, the fraction rounded to the nearest 2^-32 ns
  tfix_t target = (tfix_t'(13_501) <<< 32) + tfix_t'(64'd2_456_721_293);
  longint a, j;
  longint edges[$];
  clear_pps_totals();
  setup_addend = Addend;
  interval_setup(addend, 217, 25, 1_000, what);

  // Step so that T(a) meets the stated value, then record
  first_addend = addend;
  write_access.delete();
  write_addend.delete();
  aim_time(target, 1_500, a);
  start_record(addend);
  interval_write(1_250, a, what);
  j = a + IntervalToJ;
  $display("[%0d] %s: REF_INTERVAL 1,000 to 1,250 ns written in access cycle %0d, J = %0d", cycle, what, a, j);
  wait_until(j + longint'((tfix_t'(16_000) <<< 32) / addend));
  stop_record();

  // Check the record against the model
  build_model();
  check(obs_time[a - addend_base] == target,
        $sformatf("%s: T(a) is %s, expected %s", what, tfix_str(obs_time[a - addend_base]), tfix_str(target)));
  $display("[%0d] %s: T(a) = %s, T(J) = %s", cycle, what, tfix_str(obs_time[a - addend_base]),
           tfix_str(obs_time[j - addend_base]));
  check_record(1_000, what);
  check_pps(addend_base + 64, addend_base + obs_word.size() - 40, 217, 25, 1_000, what);

  // The word of J marks 13,750 ns in bin 6, and the next edge is 15,000 ns in bin 4 of the word of J + 468
  recorded_edges(j, j + 600, edges);
  check(edges.size() >= 2 && edges[0] == 8 * j + 6,
        $sformatf("%s: first edge from J in word J + %0d bin %0d, expected J bin 6", what,
                  edges.size() > 0 ? edges[0] / 8 - j : -1, edges.size() > 0 ? edges[0] % 8 : -1));
  check(edges.size() >= 2 && edges[1] == 8 * (j + 468) + 4,
        $sformatf("%s: second edge from J in word J + %0d bin %0d, expected J + 468 bin 4", what,
                  edges.size() > 1 ? edges[1] / 8 - j : -1, edges.size() > 1 ? edges[1] % 8 : -1));
  if (edges.size() >= 2) begin
    $display("[%0d] %s: edges from J in word J + %0d bin %0d (%s) and word J + %0d bin %0d (%s)", cycle, what,
             edges[0] / 8 - j, edges[0] % 8,
             tfix_str(model_time[edges[0] / 8 - addend_base] + tfix_t'(edges[0] % 8 + 217) * (addend >>> 3)),
             edges[1] / 8 - j, edges[1] % 8,
             tfix_str(model_time[edges[1] / 8 - addend_base] + tfix_t'(edges[1] % 8 + 217) * (addend >>> 3)));
  end
endtask

// Plan the access cycle of the next REF_INTERVAL write from the time on the port
// Kind 0 puts the edge of a boundary of the new interval in the word of J + offset, kind 1 makes the time reach a
// boundary of the new interval in cycle J + offset, kind 2 puts the edge of a boundary of the old interval in the
// word of J - offset, and kind 3 takes the earliest cycle or a cycle anywhere in the interval.
function automatic longint plan_interval_write(int kind, int offset, longint earliest, tfix_t addend, int ser_lat,
                                               longint old_ns, longint new_ns);
  longint now_cycle = cycle;
  tfix_t now_time = port_time();
  tfix_t lead = (tfix_t'(16 + ser_lat) * addend + 7) >>> 3;
  tfix_t interval = tfix_t'(kind == 2 ? old_ns : new_ns) <<< 32;
  tfix_t boundary = ((now_time + lead + interval - 1) / interval) * interval;
  if (kind == 3) begin
    longint cycles_per_interval = longint'(interval / addend) + 1;
    return offset == 0 ? earliest : earliest + longint'($urandom_range(0, 32'(cycles_per_interval - 1)));
  end
  while (1) begin
    longint at = kind == 1 ? now_cycle + longint'((boundary - now_time + addend - 1) / addend)
                           : now_cycle + 2 + longint'((boundary - lead - now_time) / addend);
    longint j = kind == 2 ? at + offset : at - offset;
    if (j - IntervalToJ >= earliest) return j - IntervalToJ;
    boundary += interval;
  end
endfunction

// Many REF_INTERVAL writes between two values, many of them with an edge of the new interval next to J
task automatic test_ref_interval_toggle();
  localparam int Pairs = 4;
  localparam int Chunks = 20;
  localparam int WritesPerChunk = 26;
  longint pair_interval[Pairs][2] = '{'{1_000, 2_000}, '{1_600, 3_125}, '{2_500, 1_000}, '{1_000, 1_250}};
  logic [31:0] pair_ns[Pairs] = '{4, 7, 1, 5};
  logic [31:0] pair_frac[Pairs] = '{32'hE000_0000, 32'h1000_0000, 32'h6000_0000, 32'h3333_3333};
  int pair_lat[Pairs] = '{114, 192, 37, 3};
  int pair_width[Pairs] = '{50, 200, 40, 25};
  int writes = 0;
  int kinds[4] = '{0, 0, 0, 0};
  int edge_at[4] = '{0, 0, 0, 0};
  int cross_at[6] = '{0, 0, 0, 0, 0, 0};
  int edge_bad[4] = '{0, 0, 0, 0};
  int cross_bad[6] = '{0, 0, 0, 0, 0, 0};
  int bad_writes = 0;
  int shown = 0;
  longint cycles = 0;
  clear_pps_totals();
  setup_addend = Addend;

  for (int p = 0; p < Pairs; p++) begin
    tfix_t addend = addend_of(pair_ns[p], pair_frac[p]);
    longint longest = pair_interval[p][0] > pair_interval[p][1] ? pair_interval[p][0] : pair_interval[p][1];
    interval_setup(addend, pair_lat[p], pair_width[p], pair_interval[p][0], $sformatf("ref_interval_toggle pair %0d", p));
    $display("[%0d] ref_interval_toggle pair %0d: REF_INTERVAL %0d and %0d ns, addend %s, SER_LATENCY %0d, PPS_WIDTH %0d",
             cycle, p, pair_interval[p][0], pair_interval[p][1], tfix_str(addend), pair_lat[p], pair_width[p]);

    // Record and check the writes in chunks, so that a failure is reported soon after its write
    // Each chunk has an even number of writes, so that it starts on the first interval of the pair.
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      string what = $sformatf("ref_interval_toggle pair %0d chunk %0d", p, chunk);
      longint last_j;
      int m = 0;
      start_record(addend);

      // Toggle, each write after the cycle J of the one before
      for (int w = 0; w < WritesPerChunk; w++) begin
        int draw = $urandom_range(0, 19);
        int kind = draw < 9 ? 0 : draw < 14 ? 1 : draw < 17 ? 2 : 3;
        int offset = kind == 0 ? (draw < 5 ? 0 : $urandom_range(1, 2)) : kind == 1 ? $urandom_range(0, 4) - 2
                     : kind == 2 ? $urandom_range(1, 3) : $urandom_range(0, 1);
        longint earliest = cycle + 3;
        longint a;
        if (interval_j.size() > 0 && interval_j[interval_j.size() - 1] > earliest) earliest = interval_j[interval_j.size() - 1];
        kinds[kind]++;
        a = plan_interval_write(kind, offset, earliest, addend, pair_lat[p], pair_interval[p][w % 2],
                                pair_interval[p][(w + 1) % 2]);
        interval_write(pair_interval[p][(w + 1) % 2], a, what);
      end
      writes += interval_j.size();
      last_j = interval_j[interval_j.size() - 1];
      wait_until(last_j + longint'((tfix_t'(2 * longest) <<< 32) / addend) + 100);
      stop_record();

      // Check the chunk's record
      build_model();
      check_record(pair_interval[p][0], what);
      check_pps(addend_base + 64, addend_base + obs_word.size() - 40, pair_lat[p], pair_width[p],
                pair_interval[p][0], what);
      cycles += obs_word.size();

      // Sort the writes by where the new interval starts next to J, and count those that the port got wrong
      mismatch_cycles.sort();
      foreach (interval_j[k]) begin
        longint j = interval_j[k];
        longint next_j = k + 1 < interval_j.size() ? interval_j[k+1] : addend_base + obs_word.size();
        longint edge_offset = first_edge_word(j, pair_lat[p], interval_value[k]) - j;
        longint crossing = first_crossing(j, interval_value[k]) - j;
        int edge_slot = edge_offset > 3 || edge_offset < 0 ? 3 : int'(edge_offset);
        int cross_slot = crossing > 3 || crossing < -2 ? 5 : int'(crossing) + 2;
        int bad = 0;
        while (m < mismatch_cycles.size() && mismatch_cycles[m] < next_j) begin
          if (mismatch_cycles[m] >= j) bad++;
          m++;
        end
        edge_at[edge_slot]++;
        cross_at[cross_slot]++;
        if (bad > 0) begin
          bad_writes++;
          edge_bad[edge_slot]++;
          cross_bad[cross_slot]++;
          if (shown < 20) $display("[%0d] %s: write %0d (%0d to %0d ns, J = %0d) has %0d cycles off the model, first new edge in J + %0d, time reaches the new grid in J + %0d",
                                   cycle, what, k, k > 0 ? interval_value[k-1] : pair_interval[p][0], interval_value[k],
                                   j, bad, edge_offset, crossing);
          shown++;
        end
      end
    end
    $display("[%0d] ref_interval_toggle pair %0d: %0d writes taken", cycle, p, writes);
  end
  $display("[%0d] ref_interval_toggle: %0d writes (%0d with a new edge planned in J to J + 2, %0d with the time planned to reach the new grid in J - 2 to J + 2, %0d with an old edge planned in J - 3 to J - 1, %0d first free or anywhere)",
           cycle, writes, kinds[0], kinds[1], kinds[2], kinds[3]);
  $display("[%0d] ref_interval_toggle: first edge of the new interval in the word of J %0d times, J + 1 %0d, J + 2 %0d, later %0d",
           cycle, edge_at[0], edge_at[1], edge_at[2], edge_at[3]);
  $display("[%0d] ref_interval_toggle: time reaches the new grid in J - 2 %0d times, J - 1 %0d, J %0d, J + 1 %0d, J + 2 %0d, later %0d",
           cycle, cross_at[0], cross_at[1], cross_at[2], cross_at[3], cross_at[4], cross_at[5]);
  $display("[%0d] ref_interval_toggle: %0d writes off the model; by first new edge J %0d, J + 1 %0d, J + 2 %0d, later %0d; by time J - 2 %0d, J - 1 %0d, J %0d, J + 1 %0d, J + 2 %0d, later %0d",
           cycle, bad_writes, edge_bad[0], edge_bad[1], edge_bad[2], edge_bad[3], cross_bad[0], cross_bad[1],
           cross_bad[2], cross_bad[3], cross_bad[4], cross_bad[5]);
  $display("[%0d] ref_interval_toggle: %0d cycles recorded, %0d PPS edges, %0d boundaries, %0d bins", cycle, cycles,
           pps_edges, pps_boundaries, pps_bins);
  check(writes == Pairs * Chunks * WritesPerChunk, $sformatf("only %0d REF_INTERVAL writes", writes));
  check(edge_at[0] >= writes / 5, $sformatf("only %0d writes with an edge of the new interval in the word of J",
                                            edge_at[0]));
endtask

// The first resynchronization after reset, with the values written before it starts
// Its load follows an interval register of 0. SER_LATENCY is written in access cycle R + 1, and an ADDEND write in
// R + 4 restarts the sequence of R + 3 in R + 8 with REF_INTERVAL written in R + 6, so J = R + 72. Without the
// ADDEND write REF_INTERVAL is written in R + 1 and J = R + 67. A CMD.STEP cannot join this sequence, because
// STEP_BUSY reads 1 in the setup cycles up to R + 2.
typedef struct {
  logic [11:0] addend_reg;
  logic [31:0] addend_value;
  int ser_lat;
  int width;
  longint interval_ns;
} reset_case_t;

task automatic reset_resync_case(reset_case_t rc, string what);
  logic [31:0] rdata1, rdata2;
  bit err1, err2;
  longint r_cycle, access, j;
  tfix_t addend = Addend;
  bit restart = rc.addend_reg != '0;
  clear_record(Addend);
  rst_n = 0;
  psel = 0;
  penable = 0;
  wait_cycles(5);
  @(negedge clk);
  rst_n = 1;
  r_cycle = cycle + 2;
  launch_dec.clear();
  pps_dec.clear();

  // Record from R + 3, the last cycle in which T is 0
  fork
    begin
      wait_until(r_cycle + 3);
      addend_base = cycle;
      addend_trace = 1;
    end
  join_none

  // Write the values that the sequence samples
  wait_until(r_cycle - 1);
  if (restart) begin
    apb(1, RegSerLatency, rc.ser_lat, rdata1, err1, access);
    check(access == r_cycle + 1 && !err1, $sformatf("%s: SER_LATENCY access in R + %0d, error %0d", what,
                                                     access - r_cycle, err1));
    addend = rc.addend_reg == RegLoopAddendNs ? (tfix_t'(rc.addend_value) <<< 32) + (Addend & FracMask)
                                              : ((Addend >>> 32) <<< 32) + tfix_t'(rc.addend_value);
    apb_pair(1, rc.addend_reg, rc.addend_value, 1, RegRefInterval, 32'(rc.interval_ns), rdata1, rdata2, err1, err2,
             access);
    check(access == r_cycle + 4 && !err1 && !err2,
          $sformatf("%s: ADDEND access in R + %0d, errors %0d and %0d", what, access - r_cycle, err1, err2));
    write_access.push_back(access);
    write_addend.push_back(addend);
    j = r_cycle + 8 + StepCycles;
    wr(RegPpsWidth, rc.width);
  end else begin
    apb_pair(1, RegRefInterval, 32'(rc.interval_ns), 1, RegCmd, 32'h8, rdata1, rdata2, err1, err2, access);
    check(access == r_cycle + 1 && !err1, $sformatf("%s: REF_INTERVAL access in R + %0d, error %0d", what,
                                                    access - r_cycle, err1));
    check(err2, $sformatf("%s: CMD.STEP set up in R + 2 taken", what));
    j = r_cycle + 3 + StepCycles;
    wr(RegPpsWidth, rc.width);
  end
  interval_j.push_back(j);
  interval_value.push_back(rc.interval_ns);
  busy_first.push_back(r_cycle + 4);
  busy_last.push_back(j - 1);
  $display("[%0d] %s: REF_INTERVAL %0d ns, addend %s, SER_LATENCY %0d written after reset, J = R + %0d", cycle,
           what, rc.interval_ns, tfix_str(addend), rc.ser_lat, j - r_cycle);
  wait_until(j + longint'((tfix_t'(4 * rc.interval_ns) <<< 32) / addend) + 100);
  stop_record();

  // No PPS before J, then the model from J on
  build_model();
  check(obs_time[0] == 0, $sformatf("%s: T(R + 3) is %s", what, tfix_str(obs_time[0])));
  begin
    int early_words = 0;
    for (longint c = addend_base; c < j; c++) if (obs_word[c - addend_base] != 0) early_words++;
    check(early_words == 0, $sformatf("%s: %0d PPS words not 0 before J", what, early_words));
  end
  check_record(0, what);
  check_pps(j, addend_base + obs_word.size() - 40, rc.ser_lat, rc.width, 0, what);
  $display("[%0d] %s: T(J) = %s, first new edge in the word of J + %0d, time reaches the first boundary in J + %0d",
           cycle, what, tfix_str(model_time[j - addend_base]), first_edge_word(j, rc.ser_lat, rc.interval_ns) - j,
           first_crossing(j, rc.interval_ns) - j);
endtask

task automatic test_ref_interval_reset();
  reset_case_t cases[3];
  clear_pps_totals();

  // Nearest the first cycle: the largest addend and latency that can reach the sequence
  // No count of this sequence can hit in its first cycle, because T(J) is at most 9.375 + 64 * 7.875 ns and the
  // word of J ends below 785 ns, short of the smallest REF_INTERVAL of 1,000 ns.
  cases[0] = '{addend_reg: RegLoopAddendNs, addend_value: 7, ser_lat: 255, width: 25, interval_ns: 1_000};
  cases[1] = '{addend_reg: RegLoopAddendFrac, addend_value: 32'hFFFF_FFFF, ser_lat: 200, width: 4_267,
               interval_ns: 1_250};
  // SER_LATENCY keeps its reset value of 0 here, because a write after R + 1 would start a second sequence
  cases[2] = '{addend_reg: '0, addend_value: 0, ser_lat: 0, width: 60, interval_ns: 1_000};
  foreach (cases[k]) reset_resync_case(cases[k], $sformatf("ref_interval_reset case %0d", k));
  $display("[%0d] ref_interval_reset: %0d PPS edges, %0d bins", cycle, pps_edges, pps_bins);
endtask

// Control unit test with modelled neighbours

typedef struct {
  int unsigned period_ns;
  int unsigned period_frac;
  int unsigned round_trip;
  int unsigned win_offset;
  int unsigned win_length;
  int unsigned state_lo;
  int unsigned state_hi;
  int unsigned nco_inc;
  int unsigned dc_cfg;
  int unsigned fade;
  int unsigned gauge;
  int unsigned filter;
  int unsigned trace_start;
  int unsigned trace_count;
  int unsigned trace_stride;
  int unsigned gate_bins;
} tb_cfg_t;

// Scheduler model: answers an arm ten cycles after the command, ignores an arm while arming,
// and a disarm cancels an arm in progress
bit refuse_next_arm = 1'b0;
int arm_countdown = 0;
int arm_pulses = 0;
int disarm_pulses = 0;
int step_pulses = 0;
int tp_clear_pulses = 0;
int dac_write_pulses = 0;
int coef_pulses = 0;
coef_wr_t last_coef;
step_t last_step;

always @(posedge clk) begin
  sched_events.arm_refused <= 1'b0;
  if (!rst_n) begin
    sched_status.armed <= 1'b0;
    arm_countdown <= 0;
  end else begin
    if (sched_cmd.arm) arm_pulses++;
    if (sched_cmd.arm && arm_countdown == 0 && !sched_status.armed) begin
      arm_countdown <= 9;
    end else if (arm_countdown == 1) begin
      arm_countdown <= 0;
      if (refuse_next_arm) begin
        sched_events.arm_refused <= 1'b1;
        refuse_next_arm = 1'b0;
      end else begin
        sched_status.armed <= 1'b1;
      end
    end else if (arm_countdown != 0) begin
      arm_countdown <= arm_countdown - 1;
    end
  end
  if (rst_n && sched_cmd.disarm) begin
    disarm_pulses++;
    sched_status.armed <= 1'b0;
    arm_countdown <= 0;
  end
  if (rst_n && sw_step.valid && !step_busy) begin
    step_pulses++;
    last_step = sw_step;
  end
  if (rst_n && cap_regs.tp_clear) tp_clear_pulses++;
  if (rst_n && servo_regs.dac_write) dac_write_pulses++;
  if (rst_n && coef_wr.valid) begin
    coef_pulses++;
    last_coef = coef_wr;
  end
end

// Time base model: a step taken in cycle r keeps it busy from r + 1 to r + 63
assign step_busy = step_busy_forced || step_busy_left != 0;

always @(posedge clk) begin
  if (!rst_n) begin
    step_busy_left <= 0;
  end else if (sw_step.valid && !step_busy) begin
    step_busy_left <= 63;
  end else if (step_busy_left != 0) begin
    step_busy_left <= step_busy_left - 1;
  end
end

// Time seen by the control unit: seconds count cycles, fraction is three times that
always @(posedge clk) begin
  tai_time.sec <= tai_time.sec + 1;
  tai_time.frac <= tai_time.frac + 3;
  tai_time.ns <= tai_time.ns + 5;
end

// Expected check outcome, written from the register map
function automatic logic [3:0] expect_reasons(tb_cfg_t c);
  logic [3:0] r = '0;
  longint unsigned extent, span;
  int unsigned hp_k = c.filter & 32'h1F;
  int unsigned out_mode = (c.filter >> 8) & 3;
  int unsigned avg = (c.filter >> 12) & 7;
  if (c.period_ns < jd_const("JD_MIN_PERIOD_NS") || c.period_ns < c.round_trip) r[0] = 1'b1;
  extent = (longint'(c.win_offset) + 4 * longint'(c.win_length) + 4) * 15;
  if (c.win_length % jd_const("JD_WIN_LENGTH_STEP") != 0 || c.win_length == 0
      || c.win_length > jd_const("JD_MAX_WIN_LENGTH") || extent > 16 * longint'(c.period_ns)) begin
    r[1] = 1'b1;
  end
  span = longint'(c.trace_start) + (longint'(c.trace_count) - 1) * longint'(c.trace_stride);
  if (c.trace_count == 0 || c.trace_stride == 0 || span >= longint'(c.win_length)) r[2] = 1'b1;
  if (c.gauge < 1 || c.gauge > jd_const("JD_MAX_GAUGE")
      || (hp_k != 0 && (hp_k < jd_const("JD_MIN_HP_K") || hp_k > jd_const("JD_MAX_HP_K")))
      || out_mode > 2 || avg > jd_const("JD_MAX_AVG_LOG2")
      || c.gate_bins < jd_const("JD_MIN_GATE_BINS") || c.gate_bins > jd_const("JD_MAX_GATE_BINS")) begin
    r[3] = 1'b1;
  end
  return r;
endfunction

function automatic tb_cfg_t base_cfg();
  tb_cfg_t c;
  c.period_ns = 100_000;
  c.period_frac = 32'h8000_0000;
  c.round_trip = 50_000;
  c.win_offset = 400;
  c.win_length = 4096;
  c.state_lo = 32'h0004_0000;
  c.state_hi = 32'h12;
  c.nco_inc = 32'h3000_0000;
  c.dc_cfg = 32'h31;
  c.fade = 32'h100;
  c.gauge = 8;
  c.filter = (10 << jd_const("JD_FILTER_HP_K_SHIFT")) | (1 << jd_const("JD_FILTER_OUT_MODE_SHIFT"))
      | (2 << jd_const("JD_FILTER_AVG_LOG2_SHIFT")) | (3 << jd_const("JD_FILTER_OUT_SHIFT_SHIFT"));
  c.trace_start = 0;
  c.trace_count = 4096;
  c.trace_stride = 1;
  c.gate_bins = 100;
  return c;
endfunction

// Draw a set near the limits of every check
function automatic tb_cfg_t random_cfg(tb_cfg_t c);
  int unsigned pick = $urandom_range(0, 15);
  c.gauge = $urandom_range(1, 256);
  c.filter = ($urandom_range(0, 1) ? $urandom_range(4, 16) : 0) | ($urandom_range(0, 2) << 8)
      | ($urandom_range(0, 4) << 12) | ($urandom_range(0, 31) << 16);
  c.win_offset = $urandom_range(0, 2000);
  c.win_length = 32 * $urandom_range(1, 64);
  c.trace_stride = $urandom_range(1, 40);
  c.trace_count = $urandom_range(1, c.win_length / c.trace_stride);
  c.trace_start = $urandom_range(0, c.win_length - 1 - (c.trace_count - 1) * c.trace_stride);
  c.dc_cfg = $urandom() & 32'hF1;
  c.nco_inc = $urandom_range(0, 3) == 0 ? $urandom() : c.nco_inc;
  case (pick)
    0: begin
      c.period_ns = 10_000 - $urandom_range(0, 1);
      c.round_trip = 0;
    end
    1: c.round_trip = c.period_ns + $urandom_range(0, 1);
    2: c.win_length = c.win_length + $urandom_range(1, 31);
    3: c.win_length = $urandom_range(0, 1) ? 0 : 131_072 + 32 * $urandom_range(0, 1);
    4: begin
      // Put the window end and its one-bin margin exactly on or just past the period
      c.period_ns = $urandom_range(11_000, 32_000);
      c.round_trip = 10_000;
      c.win_length = 32 * $urandom_range(1, 64);
      c.win_offset = (16 * c.period_ns) / 15 - 4 * c.win_length - 4 + $urandom_range(0, 1);
      c.trace_start = 0;
      c.trace_count = 1;
      c.trace_stride = 1;
    end
    5: c.trace_count = 0;
    6: c.trace_stride = 0;
    7: c.trace_start = c.win_length - (c.trace_count - 1) * c.trace_stride - $urandom_range(0, 1);
    8: c.trace_count = $urandom_range(1, (1 << 18) - 1);
    9: c.trace_stride = $urandom_range(1, (1 << 18) - 1);
    10: c.gauge = $urandom_range(0, 1) ? 0 : 257 + $urandom_range(0, 200);
    11: c.filter = (c.filter & ~32'h1F) | ($urandom_range(0, 1) ? $urandom_range(1, 3) : $urandom_range(17, 31));
    12: c.filter = c.filter | (3 << 8);
    13: c.filter = (c.filter & ~32'h7000) | ($urandom_range(5, 7) << 12);
    14: c.gate_bins = $urandom_range(0, 1) ? $urandom_range(0, 43) : $urandom_range(854, 1023);
    default: ;
  endcase
  return c;
endfunction

task automatic write_cfg(tb_cfg_t c, input bit hold_last = 1'b0);
  wr("PERIOD_NS", c.period_ns);
  wr("PERIOD_FRAC", c.period_frac);
  wr("ROUND_TRIP_NS", c.round_trip);
  wr("WIN_OFFSET", c.win_offset);
  wr("WIN_LENGTH", c.win_length);
  wr("STATE_BASE_LO", c.state_lo);
  wr("STATE_BASE_HI", c.state_hi);
  wr("NCO_INC", c.nco_inc);
  wr("DC_CFG", c.dc_cfg);
  wr("FADE_THRESH", c.fade);
  wr("GAUGE", c.gauge);
  wr("FILTER", c.filter);
  wr("TRACE_START", c.trace_start);
  wr("TRACE_COUNT", c.trace_count);
  wr("TRACE_STRIDE", c.trace_stride);
  if (hold_last) begin
    bit err;
    apb_write(12'(jd_reg("GATE_BINS")), c.gate_bins, err, 4'hF, 1'b1);
    check_true("GATE_BINS write refused", !err);
  end else begin
    wr("GATE_BINS", c.gate_bins);
  end
endtask

// Compare one ring entry with a register set
function automatic void check_entry(string what, ring_idx_t idx, tb_cfg_t c, logic reinit,
                                    logic hp_reset, logic [SeqWidth-1:0] seq);
  ring_entry_t e = ring[idx];
  check_true($sformatf("%s: entry %0d valid", what, idx), e.valid);
  check_eq($sformatf("%s: reinit", what), 32'(e.reinit), 32'(reinit));
  check_eq($sformatf("%s: hp_reset", what), 32'(e.hp_reset), 32'(hp_reset));
  check_eq($sformatf("%s: seq", what), 32'(e.seq), 32'(seq));
  check_eq($sformatf("%s: period_ns", what), 32'(e.cfg.period_ns), c.period_ns & 32'hFF_FFFF);
  check_eq($sformatf("%s: period_frac", what), e.cfg.period_frac, c.period_frac);
  check_eq($sformatf("%s: win_offset", what), 32'(e.cfg.win_offset), c.win_offset);
  check_eq($sformatf("%s: win_length", what), 32'(e.cfg.win_length), c.win_length & 32'h3_FFFF);
  check_eq($sformatf("%s: state_base", what), 32'(e.cfg.state_base),
           ((c.state_hi & 32'hFF) << 20) | (c.state_lo >> 12));
  check_eq($sformatf("%s: nco_inc", what), e.cfg.nco_inc, c.nco_inc);
  check_eq($sformatf("%s: mf_set", what), 32'(e.cfg.mf_set), c.dc_cfg & 1);
  check_eq($sformatf("%s: mf_shift", what), 32'(e.cfg.mf_shift), (c.dc_cfg >> 4) & 32'hF);
  check_eq($sformatf("%s: fade_thresh", what), e.cfg.fade_thresh, c.fade);
  check_eq($sformatf("%s: gauge", what), 32'(e.cfg.gauge), c.gauge & 32'h1FF);
  check_eq($sformatf("%s: hp_k", what), 32'(e.cfg.hp_k), c.filter & 32'h1F);
  check_eq($sformatf("%s: out_mode", what), 32'(e.cfg.out_mode), (c.filter >> 8) & 3);
  check_eq($sformatf("%s: avg_log2", what), 32'(e.cfg.avg_log2), (c.filter >> 12) & 7);
  check_eq($sformatf("%s: out_shift", what), 32'(e.cfg.out_shift), (c.filter >> 16) & 32'h1F);
  check_eq($sformatf("%s: trace_start", what), 32'(e.cfg.trace_start), c.trace_start & 32'h3_FFFF);
  check_eq($sformatf("%s: trace_count", what), 32'(e.cfg.trace_count), c.trace_count & 32'h3_FFFF);
  check_eq($sformatf("%s: trace_stride", what), 32'(e.cfg.trace_stride),
           c.trace_stride & 32'h3_FFFF);
  check_eq($sformatf("%s: gate_bins", what), 32'(e.cfg.gate_bins), c.gate_bins & 32'h3FF);
endfunction

function automatic logic differs_reinit(tb_cfg_t a, tb_cfg_t b);
  return a.win_offset != b.win_offset || a.win_length != b.win_length || a.state_lo != b.state_lo
      || a.state_hi != b.state_hi || a.nco_inc != b.nco_inc || (a.dc_cfg & 1) != (b.dc_cfg & 1);
endfunction

function automatic logic differs_hp(tb_cfg_t a, tb_cfg_t b);
  return a.gauge != b.gauge || (a.filter & 32'h1F) != (b.filter & 32'h1F)
      || ((a.filter >> 8) & 3) != ((b.filter >> 8) & 3);
endfunction

// Sequence number of the entry at ring_cur_idx. Only a launch advances it, and an ARM
// rewrites the current entry with it, so it is 0 from reset until the first launch.
logic [SeqWidth-1:0] seq_current;

// Sequence number of the entry named by the latest launch, as seen on the ring
logic [SeqWidth-1:0] seq_launched;

// Launch in the current cycle; the caller is at a falling edge
task automatic launch_now();
  launch.valid = 1'b1;
  launch.ring_idx = ring_cur_idx;
  launch.ser_bin = 3'($urandom());
  seq_launched = ring[ring_cur_idx].seq;
  check_eq("launched entry holds the current number", 32'(seq_launched), 32'(seq_current));
  seq_current++;
  @(negedge clk);
  launch.valid = 1'b0;
endtask

// Launch, then check the ring has advanced two cycles after the launch cycle
tb_cfg_t current;

task automatic launch_and_check(string what, bit applied, tb_cfg_t next);
  ring_idx_t previous = ring_cur_idx;
  launch_now();
  check_eq($sformatf("%s: index one cycle after the launch", what), 32'(ring_cur_idx), 32'(previous));
  @(negedge clk);
  check_eq($sformatf("%s: index two cycles after the launch", what), 32'(ring_cur_idx),
           32'(ring_idx_t'(previous + 1)));
  if (applied) begin
    check_entry(what, ring_cur_idx, next, differs_reinit(next, current), differs_hp(next, current),
                seq_current);
    current = next;
  end else begin
    check_entry(what, ring_cur_idx, current, 1'b0, 1'b0, seq_current);
  end
endtask

// Check that an ARM left the current entry's number alone
function automatic void check_arm_seq(string what);
  check_eq($sformatf("%s: seq after the ARM", what), 32'(ring[ring_cur_idx].seq), 32'(seq_current));
endfunction

// Arm with a set and check pulse 0's entry
task automatic arm_and_check(string what, tb_cfg_t c);
  int previous = arm_pulses;
  logic [31:0] data;
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  check_eq($sformatf("%s: arm pulses", what), arm_pulses, previous + 1);
  check_entry(what, ring_cur_idx, c, 1'b1, 1'b1, seq_current);
  current = c;
  rd("STATUS", data);
  check_eq($sformatf("%s: armed", what), data & jd_const("JD_STATUS_ARMED"),
           jd_const("JD_STATUS_ARMED"));
endtask

task automatic expect_apply_status(string what, logic [31:0] want);
  logic [31:0] data;
  rd("APPLY_STATUS", data);
  check_eq(what, data & 32'hFF, want);
endtask

// APPLY captured at a launch, in every timing relation to the write
task automatic unit_apply();
  tb_cfg_t c, next;
  logic [3:0] reasons;
  logic [31:0] data;
  int accepted = 0, rejected = 0;
  $display("tb_regs: arming, APPLY at launches and the ring");

  c = base_cfg();
  write_cfg(c);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  seq_current = 0;
  arm_and_check("arm", c);

  // A launch without APPLY copies the set
  launch_and_check("plain launch", 1'b0, c);

  // A gauge change restarts the high-pass state only
  next = c;
  next.gauge = 16;
  write_cfg(next);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  wr_refused("GAUGE", 3);
  launch_and_check("gauge change", 1'b1, next);
  expect_apply_status("APPLY accepted", jd_const("JD_APPLY_STATUS_APPLY_OK"));
  rd("STATUS", data);
  check_eq("APPLY_PENDING cleared", data & jd_const("JD_STATUS_APPLY_PENDING"), 0);

  // A window change reinitializes the pulse
  next.win_offset = 800;
  write_cfg(next);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  launch_and_check("window change", 1'b1, next);

  // APPLY written in the launch cycle waits for the following launch
  next.gauge = 9;
  write_cfg(next);
  fork
    wr("CMD", jd_const("JD_CMD_APPLY"));
    begin
      @access_ev;
      launch_and_check("APPLY in the launch cycle", 1'b0, next);
    end
  join
  rd("STATUS", data);
  check_eq("APPLY still pending", data & jd_const("JD_STATUS_APPLY_PENDING"),
           jd_const("JD_STATUS_APPLY_PENDING"));
  launch_and_check("following launch", 1'b1, next);

  // Shadow write, APPLY back to back, launch in the next cycle
  next.gauge = 10;
  next.win_length = 2048;
  next.trace_count = 2048;
  write_cfg(next, 1'b1);
  fork
    begin
      bit err;
      apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_APPLY"), err);
    end
    begin
      @access_ev;
      @(negedge clk);
      launch_and_check("launch right after APPLY", 1'b1, next);
    end
  join

  // Random sets, accepted or rejected against the expected checks
  for (int n = 0; n < 120; n++) begin
    next = random_cfg(current);
    reasons = expect_reasons(next);
    write_cfg(next);
    wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
    wr("CMD", jd_const("JD_CMD_APPLY"));
    wait_cycles($urandom_range(0, 3));
    launch_and_check($sformatf("random set %0d", n), reasons == 0, next);
    if (reasons == 0) begin
      accepted++;
      expect_apply_status($sformatf("random set %0d accepted", n), jd_const("JD_APPLY_STATUS_APPLY_OK"));
      rd("IRQ_STATUS", data);
      check_eq($sformatf("random set %0d IRQ", n), data & 3, jd_const("JD_IRQ_APPLIED"));
    end else begin
      rejected++;
      expect_apply_status($sformatf("random set %0d rejected", n),
                          jd_const("JD_APPLY_STATUS_APPLY_REJECTED")
                          | (32'(reasons) << jd_const("JD_APPLY_STATUS_APPLY_REASON_SHIFT")));
      rd("IRQ_STATUS", data);
      check_eq($sformatf("random set %0d IRQ", n), data & 3, jd_const("JD_IRQ_REJECTED"));
    end
  end
  $display("tb_regs: %0d random sets accepted, %0d rejected", accepted, rejected);
  check_true("random sets exercised both outcomes", accepted > 10 && rejected > 10);
endtask

// Arming refusals and re-arming with a new set
task automatic unit_arm();
  tb_cfg_t c;
  logic [31:0] data;
  bit err;
  int previous;
  $display("tb_regs: arm refusals, disarm and re-arm");

  // Refused while armed
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true("ARM while armed gave no PSLVERR", err);
  rd("IRQ_STATUS", data);
  check_eq("ARM_REFUSED while armed", data, jd_const("JD_IRQ_ARM_REFUSED"));

  // Disarm by clearing ENABLE, then refused while disabled
  previous = disarm_pulses;
  wr("CTRL", 0);
  wait_cycles(2);
  check_eq("disarm on ENABLE clear", disarm_pulses, previous + 1);
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true("ARM while disabled gave no PSLVERR", err);

  // A set failing its checks is refused and not armed
  c = base_cfg();
  c.gauge = 0;
  c.period_ns = 9_999;
  write_cfg(c);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  previous = arm_pulses;
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(6);
  check_eq("no arm pulse on a failed check", arm_pulses, previous);
  rd("APPLY_STATUS", data);
  check_eq("ARM reason", data & 32'hFF00, jd_const("JD_APPLY_STATUS_ARM_REFUSED")
           | (32'(expect_reasons(c)) << jd_const("JD_APPLY_STATUS_ARM_REASON_SHIFT")));
  rd("IRQ_STATUS", data);
  check_eq("ARM_REFUSED on a failed check", data, jd_const("JD_IRQ_ARM_REFUSED"));

  // The scheduler refuses T0
  c = base_cfg();
  c.state_lo = 32'h0080_0000;
  c.period_ns = 200_000;
  write_cfg(c);
  refuse_next_arm = 1'b1;
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  rd("APPLY_STATUS", data);
  check_eq("scheduler refusal", data & 32'h300, jd_const("JD_APPLY_STATUS_ARM_REFUSED"));
  check_entry("entry after a scheduler refusal", ring_cur_idx, c, 1'b1, 1'b1, seq_current);

  // Re-arm with a new set, which becomes pulse 0 of the new run
  arm_and_check("re-arm with a new set", c);
  launch_and_check("first launch after re-arm", 1'b0, c);
  previous = disarm_pulses;
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wait_cycles(2);
  check_eq("disarm on CMD.DISARM", disarm_pulses, previous + 1);

  // A second ARM while the scheduler is still arming is refused and leaves pulse 0's entry alone
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  previous = arm_pulses;
  wr("CMD", jd_const("JD_CMD_ARM"));
  wr("GAUGE", 20);
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true("ARM while the scheduler arms gave no PSLVERR", err);
  check_true("scheduler model still arming at the second ARM", sched_status.armed === 1'b0);
  wait_cycles(14);
  check_eq("one arm pulse for two ARM commands", arm_pulses, previous + 1);
  check_entry("entry after a refused second ARM", ring_cur_idx, c, 1'b1, 1'b1, seq_current);
  rd("IRQ_STATUS", data);
  check_eq("ARM_REFUSED for the second ARM", data, jd_const("JD_IRQ_ARM_REFUSED"));
  rd("STATUS", data);
  check_eq("armed by the first ARM", data & jd_const("JD_STATUS_ARMED"), jd_const("JD_STATUS_ARMED"));
  wr("GAUGE", c.gauge);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Time base rates and latencies, refused from ARM until the scheduler is disarmed
string timing_regs[4] = '{"ADDEND_NS", "ADDEND_FRAC", "SER_LATENCY", "DES_LATENCY"};

function automatic logic [31:0] mask_of(string name);
  int unsigned offset, mask, reset;
  int access;
  for (int i = 0; i < jd_reg_count(); i++) begin
    if (jd_reg_name(i) == name) begin
      jd_reg_info(i, offset, mask, reset, access);
      return mask;
    end
  end
  fail($sformatf("no mask for %s", name));
  return '0;
endfunction

// Write a new value to one register and check the answer against the expected refusal
task automatic timing_write(string what, string name, bit refused);
  logic [31:0] old_value, read_back, value;
  bit err;
  rd(name, old_value);
  value = (old_value + 32'h1) & mask_of(name);
  apb_write(12'(jd_reg(name)), value, err);
  check_eq($sformatf("%s: %s PSLVERR", what, name), 32'(err), 32'(refused));
  rd(name, read_back);
  check_eq($sformatf("%s: %s read back", what, name), read_back, refused ? old_value : value);
endtask

task automatic unit_timing_frozen();
  logic [31:0] data;
  bit err;
  logic armed_at_setup;
  $display("tb_regs: addend and latency writes refused while armed or arming");
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  rd("STATUS", data);
  check_eq("disarmed old_value the addend checks", data & jd_const("JD_STATUS_ARMED"), 0);

  // Accept every write while disarmed
  foreach (timing_regs[i]) timing_write("disarmed", timing_regs[i], 1'b0);

  foreach (timing_regs[i]) begin
    logic [31:0] old_value;

    // Refuse a write right behind the ARM, while the scheduler is still arming
    rd(timing_regs[i], old_value);
    wr("CMD", jd_const("JD_CMD_ARM"));
    apb_write(12'(jd_reg(timing_regs[i])), (old_value + 32'h1) & mask_of(timing_regs[i]), err);
    check_true($sformatf("%s right behind ARM gave no PSLVERR", timing_regs[i]), err);
    check_true("scheduler model still arming", sched_status.armed === 1'b0);
    wait_cycles(14);
    check_arm_seq($sformatf("ARM before the %s checks", timing_regs[i]));
    expect_reg(timing_regs[i], old_value);

    // Refuse every one of them while armed, and leave other time base registers writable
    rd("STATUS", data);
    check_eq("armed for the addend checks", data & jd_const("JD_STATUS_ARMED"),
             jd_const("JD_STATUS_ARMED"));
    foreach (timing_regs[j]) timing_write("armed", timing_regs[j], 1'b1);
    timing_write("armed", "PPS_WIDTH", 1'b0);

    // Judge a write right behind DISARM by STATUS.ARMED in its setup cycle
    rd(timing_regs[i], old_value);
    fork
      begin
        bit e;
        wr("CMD", jd_const("JD_CMD_DISARM"));
        apb_write(12'(jd_reg(timing_regs[i])), (old_value + 32'h2) & mask_of(timing_regs[i]), e);
        err = e;
      end
      begin
        @access_ev;
        @setup_ev;
        armed_at_setup = sched_status.armed;
      end
    join
    check_eq($sformatf("%s right behind DISARM", timing_regs[i]), 32'(err),
             32'(armed_at_setup));
    wait_cycles(4);
    foreach (timing_regs[j]) timing_write("after DISARM", timing_regs[j], 1'b0);
  end

  // Refuse during an ARM that the scheduler then refuses, and accept once it has answered
  refuse_next_arm = 1'b1;
  wr("CMD", jd_const("JD_CMD_ARM"));
  timing_write("during a refused ARM", "ADDEND_FRAC", 1'b1);
  wait_cycles(14);
  check_arm_seq("ARM refused by the scheduler");
  rd("APPLY_STATUS", data);
  check_eq("scheduler refused the ARM", data & 32'h300, jd_const("JD_APPLY_STATUS_ARM_REFUSED"));
  foreach (timing_regs[j]) timing_write("after a refused ARM", timing_regs[j], 1'b0);

  // Leave the reset rates for the later checks
  wr("ADDEND_NS", reset_of("ADDEND_NS"));
  wr("ADDEND_FRAC", reset_of("ADDEND_FRAC"));
  wr("SER_LATENCY", reset_of("SER_LATENCY"));
  wr("DES_LATENCY", reset_of("DES_LATENCY"));
  wr("PPS_WIDTH", reset_of("PPS_WIDTH"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Expected WRITE_REFUSAL word for a refused write
function automatic logic [31:0] refusal_word(string name, bit armed, bit loop_en, bit busy);
  logic [31:0] word;
  word = jd_reg(name) << jd_const("JD_WRITE_REFUSAL_ADDR_SHIFT");
  if (armed) word |= jd_const("JD_WRITE_REFUSAL_ARMED");
  if (loop_en) word |= jd_const("JD_WRITE_REFUSAL_LOOP_EN");
  if (busy) word |= jd_const("JD_WRITE_REFUSAL_STEP_BUSY");
  return word;
endfunction

// Write one register, expect the refusal, and check WRITE_REFUSAL afterwards
task automatic refusal_write(string what, string name, logic [31:0] value, bit refused,
                             logic [31:0] want);
  bit err;
  apb_write(12'(jd_reg(name)), value, err);
  check_eq($sformatf("%s: %s PSLVERR", what, name), 32'(err), 32'(refused));
  expect_reg("WRITE_REFUSAL", want);
endtask

string loop_regs[5] = '{"REF_INTERVAL", "SER_LATENCY", "DES_LATENCY", "ADDEND_NS", "ADDEND_FRAC"};

task automatic unit_write_refusal();
  logic [31:0] data, last, old_value;
  bit err;
  int previous;
  $display("tb_regs: timing writes under a running loop, during a step, and WRITE_REFUSAL");
  wait_cycles(64);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  expect_reg("WRITE_REFUSAL", refusal_word("ADDEND_FRAC", 1'b1, 1'b0, 1'b0));

  // Refuse the rates and latencies while LOOP_EN is set, with or without DAC_MANUAL
  wr("SERVO_CTRL", jd_const("JD_SERVO_CTRL_LOOP_EN"));
  foreach (loop_regs[i]) begin
    rd(loop_regs[i], old_value);
    refusal_write("loop enabled", loop_regs[i], (old_value + 32'h1) & mask_of(loop_regs[i]),
                  1'b1, refusal_word(loop_regs[i], 1'b0, 1'b1, 1'b0));
    expect_reg(loop_regs[i], old_value);
  end
  wr("SERVO_CTRL", jd_const("JD_SERVO_CTRL_LOOP_EN") | jd_const("JD_SERVO_CTRL_DAC_MANUAL"));
  last = refusal_word("ADDEND_FRAC", 1'b0, 1'b1, 1'b0);
  refusal_write("loop enabled in manual mode", "ADDEND_FRAC", 32'h1, 1'b1, last);
  timing_write("loop enabled", "PPS_WIDTH", 1'b0);
  expect_reg("WRITE_REFUSAL", last);

  // Refuse a step with nanoseconds or fraction, take a whole-second step
  wr("STEP_SEC_LO", 32'h1);
  wr("STEP_SEC_HI", 32'h0);
  wr("STEP_NS", 32'h5);
  wr("STEP_FRAC", 32'h0);
  previous = step_pulses;
  last = refusal_word("CMD", 1'b0, 1'b1, 1'b0);
  refusal_write("step with ns under the loop", "CMD", jd_const("JD_CMD_STEP"), 1'b1, last);
  wr("STEP_NS", 32'h0);
  wr("STEP_FRAC", 32'h8000_0000);
  refusal_write("step with fraction under the loop", "CMD", jd_const("JD_CMD_STEP"), 1'b1, last);
  check_eq("no step refused under the loop", step_pulses, previous);
  wr("STEP_FRAC", 32'h0);
  refusal_write("whole-second step under the loop", "CMD", jd_const("JD_CMD_STEP"), 1'b0, last);
  wait_cycles(2);
  check_eq("whole-second step taken under the loop", step_pulses, previous + 1);
  check_eq("whole-second step seconds", 32'(last_step.sec), 32'h1);
  check_eq("whole-second step ns", 32'(unsigned'(last_step.ns)), 32'h0);

  // A STEP while busy and the loop runs gives both reasons
  wr("STEP_NS", 32'h7);
  last = refusal_word("CMD", 1'b0, 1'b1, 1'b1);
  refusal_write("step while busy under the loop", "CMD", jd_const("JD_CMD_STEP"), 1'b1, last);
  wait_cycles(64);
  wr("SERVO_CTRL", 0);

  // Leave WRITE_REFUSAL unchanged on other refusals and on taken writes
  refusal_write("RO write", "ID", 32'h0, 1'b1, last);
  refusal_write("RO write to WRITE_REFUSAL", "WRITE_REFUSAL", 32'h0, 1'b1, last);
  wr("CTRL", 0);
  refusal_write("ARM while disabled", "CMD", jd_const("JD_CMD_ARM"), 1'b1, last);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  refusal_write("taken ADDEND_FRAC write", "ADDEND_FRAC", reset_of("ADDEND_FRAC"), 1'b0, last);

  // Refuse an addend write while a step is busy in the setup cycle, loop off and disarmed
  wr("STEP_NS", 32'h0);
  wr("CMD", jd_const("JD_CMD_STEP"));
  last = refusal_word("ADDEND_NS", 1'b0, 1'b0, 1'b1);
  refusal_write("addend during a step", "ADDEND_NS", 32'h2, 1'b1, last);
  expect_reg("ADDEND_NS", reset_of("ADDEND_NS"));
  timing_write("during a step", "SER_LATENCY", 1'b0);
  expect_reg("WRITE_REFUSAL", last);
  wait_cycles(64);
  wr("SER_LATENCY", reset_of("SER_LATENCY"));
  step_busy_forced = 1'b1;
  fork
    apb_write(12'(jd_reg("ADDEND_FRAC")), 32'h1, err);
    begin
      @access_ev;
      step_busy_forced = 1'b0;
    end
  join
  check_true("addend taken although busy in its setup cycle", err);
  expect_reg("ADDEND_FRAC", reset_of("ADDEND_FRAC"));
  last = refusal_word("ADDEND_FRAC", 1'b0, 1'b0, 1'b1);
  expect_reg("WRITE_REFUSAL", last);
  fork
    apb_write(12'(jd_reg("ADDEND_FRAC")), 32'h2, err);
    begin
      @access_ev;
      step_busy_forced = 1'b1;
    end
  join
  check_true("addend refused for busy seen only in the access cycle", !err);
  step_busy_forced = 1'b0;
  expect_reg("ADDEND_FRAC", 32'h2);
  expect_reg("WRITE_REFUSAL", last);
  wr("ADDEND_FRAC", reset_of("ADDEND_FRAC"));

  // Give every reason that applies: armed, loop enabled and busy together
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  check_arm_seq("ARM for the reason checks");
  rd("STATUS", data);
  check_eq("armed for the reason checks", data & jd_const("JD_STATUS_ARMED"),
           jd_const("JD_STATUS_ARMED"));
  refusal_write("latency while armed", "DES_LATENCY", 32'h3, 1'b1,
                refusal_word("DES_LATENCY", 1'b1, 1'b0, 1'b0));
  wr("SERVO_CTRL", jd_const("JD_SERVO_CTRL_LOOP_EN"));
  refusal_write("interval while armed under the loop", "REF_INTERVAL", 32'h1000, 1'b1,
                refusal_word("REF_INTERVAL", 1'b0, 1'b1, 1'b0));
  refusal_write("latency while armed under the loop", "SER_LATENCY", 32'h3, 1'b1,
                refusal_word("SER_LATENCY", 1'b1, 1'b1, 1'b0));
  step_busy_forced = 1'b1;
  refusal_write("addend with every reason", "ADDEND_NS", 32'h2, 1'b1,
                refusal_word("ADDEND_NS", 1'b1, 1'b1, 1'b1));
  refusal_write("latency while busy, armed and under the loop", "SER_LATENCY", 32'h4, 1'b1,
                refusal_word("SER_LATENCY", 1'b1, 1'b1, 1'b0));
  refusal_write("whole-second step while busy", "CMD", jd_const("JD_CMD_STEP"), 1'b1,
                refusal_word("CMD", 1'b0, 1'b0, 1'b1));
  step_busy_forced = 1'b0;
  wr("SERVO_CTRL", 0);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wait_cycles(4);
  foreach (loop_regs[i]) timing_write("loop off and disarmed", loop_regs[i], 1'b0);

  // Leave the reset rates for the later checks
  foreach (loop_regs[i]) wr(loop_regs[i], reset_of(loop_regs[i]));
  wr("STEP_SEC_LO", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// One event source: its counter, if any, and its interrupt bit, if any
typedef struct {
  string counter;
  string irq;
} source_t;

source_t sources[27] = '{
  '{"CNT_LATE", "JD_IRQ_LATE"},
  '{"CNT_SKIPPED", "JD_IRQ_SKIPPED"},
  '{"CNT_STALE", "JD_IRQ_STALE"},
  '{"CNT_RERR_BIN", ""},
  '{"CNT_RERR", "JD_IRQ_RERR"},
  '{"CNT_DROPPED", "JD_IRQ_DROPPED"},
  '{"CNT_BERR", "JD_IRQ_BERR"},
  '{"CNT_FADE", "JD_IRQ_FADE"},
  '{"CNT_OVERRANGE", "JD_IRQ_OVERRANGE"},
  '{"", "JD_IRQ_TP_ERR"},
  '{"CNT_HOST_LOST", "JD_IRQ_HOST_LOST"},
  '{"CNT_TRACE_SKIPPED", "JD_IRQ_TRACE_SKIPPED"},
  '{"CNT_LAUNCH_SKIPPED", "JD_IRQ_LAUNCH_SKIPPED"},
  '{"CNT_LAUNCHED", ""},
  '{"", "JD_IRQ_STEP_DISARM"},
  '{"", "JD_IRQ_ARM_REFUSED"},
  '{"CNT_GLITCH", "JD_IRQ_GLITCH"},
  '{"CNT_DOUBLED", "JD_IRQ_DOUBLED"},
  '{"CNT_MISSING", "JD_IRQ_MISSING"},
  '{"CNT_OUTSIDE", "JD_IRQ_OUTSIDE"},
  '{"CNT_REF_LOSS", "JD_IRQ_REF_LOSS"},
  '{"CNT_LOCK_GAINED", "JD_IRQ_LOCK_GAINED"},
  '{"CNT_LOCK_LOST", "JD_IRQ_LOCK_LOST"},
  '{"", "JD_IRQ_TS_NEW"},
  '{"CNT_REF_RETURN", "JD_IRQ_REF_RETURN"},
  '{"CNT_WIN_OVERLAP", "JD_IRQ_WIN_OVERLAP"},
  '{"CNT_COMP_SAT", "JD_IRQ_COMP_SAT"}
};

// Set or clear one event strobe
task automatic set_event(int source, logic value);
  case (source)
    0: stream_events.late = value;
    1: stream_events.skipped = value;
    2: stream_events.stale = value;
    3: stream_events.rerr_bin = value;
    4: stream_events.rerr = value;
    5: stream_events.dropped = value;
    6: stream_events.berr = value;
    7: demod_events.fade = value;
    8: cap_events.ovr_bin = value;
    9: cap_events.tp_err = value;
    10: packer_events.host_lost = value;
    11: packer_events.trace_skipped = value;
    12: sched_events.launch_skipped = value;
    13: sched_events.launched = value;
    14: sched_events.step_disarm = value;
    15: sched_events.arm_refused = value;
    16: servo_events.glitch = value;
    17: servo_events.doubled = value;
    18: servo_events.missing = value;
    19: servo_events.outside = value;
    20: servo_events.ref_loss = value;
    21: servo_events.lock_gained = value;
    22: servo_events.lock_lost = value;
    23: servo_events.ts_new = value;
    24: servo_events.ref_return = value;
    25: cap_events.win_overlap = value;
    26: comp_events.sat_bin = value;
    default: fail("no such event source");
  endcase
endtask

task automatic pulse_event(int source, int cycles);
  set_event(source, 1'b1);
  repeat (cycles) @(negedge clk);
  set_event(source, 1'b0);
endtask

task automatic clear_counters();
  for (int i = 0; i < jd_const("JD_CNT_COUNT"); i++) begin
    bit err;
    apb_write(12'(jd_const("JD_CNT_FIRST_OFFSET") + 4 * i), 0, err);
  end
endtask

// Counters, interrupt sources and the meeting cases on one register
task automatic unit_counters();
  logic [31:0] data, irq_all;
  bit err;
  int times;
  $display("tb_regs: every event source, counters and interrupts");
  irq_all = jd_const("JD_IRQ_ALL");
  wr("CTRL", 0);
  wait_idle("before the counter checks");

  // Every counter and every interrupt bit has a source here or in the APPLY and drain checks
  begin
    logic [31:0] irq_seen;
    irq_seen = jd_const("JD_IRQ_APPLIED") | jd_const("JD_IRQ_REJECTED") | jd_const("JD_IRQ_IDLE");
    for (int s = 0; s < $size(sources); s++) begin
      if (sources[s].irq != "") irq_seen |= jd_const(sources[s].irq);
    end
    check_eq("interrupt bits with a source", irq_seen, irq_all);
    for (int i = 0; i < jd_const("JD_CNT_COUNT"); i++) begin
      int found = 0;
      for (int s = 0; s < $size(sources); s++) begin
        if (sources[s].counter != ""
            && jd_reg(sources[s].counter) == jd_const("JD_CNT_FIRST_OFFSET") + 4 * i) begin
          found++;
        end
      end
      check_eq($sformatf("sources of counter %0d", i), found, 1);
    end
  end

  for (int s = 0; s < $size(sources); s++) begin
    clear_counters();
    wr("IRQ_STATUS", irq_all);
    times = $urandom_range(1, 9);
    pulse_event(s, times);
    wait_cycles(1);
    rd("IRQ_STATUS", data);
    check_eq($sformatf("IRQ_STATUS after source %0d", s), data,
             sources[s].irq == "" ? 32'h0 : jd_const(sources[s].irq));
    for (int i = 0; i < jd_const("JD_CNT_COUNT"); i++) begin
      apb_read(12'(jd_const("JD_CNT_FIRST_OFFSET") + 4 * i), data, err);
      if (sources[s].counter != ""
          && jd_const("JD_CNT_FIRST_OFFSET") + 4 * i == jd_reg(sources[s].counter)) begin
        check_eq($sformatf("%s after %0d events", sources[s].counter, times), data, times);
      end else begin
        check_eq($sformatf("counter %0d after source %0d", i, s), data, 0);
      end
    end
  end
  // An increment in the setup cycle shows, one in the access cycle does not
  clear_counters();
  fork
    begin
      bit e;
      apb_read(12'(jd_reg("CNT_LATE")), data, e);
    end
    begin
      @setup_ev;
      pulse_event(0, 1);
      pulse_event(0, 1);
    end
  join
  check_eq("count read while it increments", data, 1);
  expect_reg("CNT_LATE", 2);

  // A clear in the same cycle as an increment leaves 1
  fork
    wr("CNT_LATE", 0);
    begin
      @access_ev;
      pulse_event(0, 1);
    end
  join
  expect_reg("CNT_LATE", 1);

  // A read right behind a clear, with events in the clear's access cycle and in both read cycles
  fork
    begin
      bit e;
      apb_write(12'(jd_reg("CNT_LATE")), 0, e, 4'hF, 1'b1);
      apb_read(12'(jd_reg("CNT_LATE")), data, e);
    end
    begin
      @access_ev;
      pulse_event(0, 3);
    end
  join
  check_eq("count read right behind its clear", data, 2);
  expect_reg("CNT_LATE", 3);

  // Reads of other registers right behind a counter read see no counter bits
  begin
    logic [31:0] count_read, id_read, unmapped_read, stale_read;
    bit count_err, id_err, unmapped_err, stale_err;
    apb_xfer(1'b0, 12'(jd_reg("CNT_LATE")), '0, 4'h0, count_read, count_err, 1'b1);
    apb_xfer(1'b0, 12'(jd_reg("ID")), '0, 4'h0, id_read, id_err, 1'b1);
    apb_xfer(1'b0, 12'(jd_reg("CNT_LATE")), '0, 4'h0, count_read, count_err, 1'b1);
    apb_xfer(1'b0, 12'h7F0, '0, 4'h0, unmapped_read, unmapped_err, 1'b1);
    apb_xfer(1'b0, 12'(jd_reg("CNT_LATE")), '0, 4'h0, count_read, count_err, 1'b1);
    apb_xfer(1'b0, 12'(jd_reg("CNT_STALE")), '0, 4'h0, stale_read, stale_err);
    check_eq("CNT_LATE in a run of reads", count_read, 3);
    check_eq("ID right behind a counter read", id_read, reset_of("ID"));
    check_true("unmapped read right behind a counter read gave no PSLVERR", unmapped_err);
    check_eq("unmapped read right behind a counter read", unmapped_read, 0);
    check_eq("CNT_STALE right behind CNT_LATE", stale_read, 0);
    check_true("run of reads answered with PSLVERR", !count_err && !id_err && !stale_err);
  end

  // A W1C in the same cycle as a new event leaves the bit set
  wr("IRQ_STATUS", irq_all);
  pulse_event(0, 1);
  fork
    wr("IRQ_STATUS", jd_const("JD_IRQ_LATE"));
    begin
      @access_ev;
      pulse_event(0, 1);
    end
  join
  rd("IRQ_STATUS", data);
  check_eq("W1C against a new event", data & jd_const("JD_IRQ_LATE"), jd_const("JD_IRQ_LATE"));

  // A long event train, then saturation from a preset count
  clear_counters();
  pulse_event(7, 100_000);
  expect_reg("CNT_FADE", 100_000);
  force u_unit.u_counters.count_q[7] = 32'hFFFF_FFF0;
  @(negedge clk);
  release u_unit.u_counters.count_q[7];
  pulse_event(7, 40);
  expect_reg("CNT_FADE", jd_const("JD_CNT_MAX"));
  fork
    begin
      bit e;
      apb_read(12'(jd_reg("CNT_FADE")), data, e);
    end
    begin
      @setup_ev;
      pulse_event(7, 2);
    end
  join
  check_eq("saturated count read while it is incremented", data, jd_const("JD_CNT_MAX"));
  wr("CNT_FADE", 0);
  expect_reg("CNT_FADE", 0);
  wr("IRQ_STATUS", irq_all);
endtask

// Commands towards the other units, the coefficient port and the time latch
task automatic unit_commands();
  logic [31:0] data, sec, frac;
  bit err;
  int previous;
  $display("tb_regs: step, test-pattern clear, DAC write, coefficients and time latch");

  // Step, and its refusal while busy
  wr("STEP_SEC_LO", 32'hFFFF_FFFE);
  wr("STEP_SEC_HI", 32'hFFFF);
  wr("STEP_NS", 32'h7FFF_FF00);
  wr("STEP_FRAC", 32'h1234_5678);
  previous = step_pulses;
  wr("CMD", jd_const("JD_CMD_STEP"));
  wait_cycles(2);
  check_eq("step pulses", step_pulses, previous + 1);
  check_eq("step seconds", 32'(last_step.sec), 32'hFFFF_FFFE);
  check_true("step seconds sign", last_step.sec < 0);
  check_eq("step ns", 32'(unsigned'(last_step.ns)), 32'h7FFF_FF00);
  check_eq("step frac", last_step.frac, 32'h1234_5678);
  wait_cycles(64);
  step_busy_forced = 1'b1;
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_STEP"), err);
  check_true("STEP while busy gave no PSLVERR", err);
  wait_cycles(2);
  check_eq("no step while busy", step_pulses, previous + 1);
  step_busy_forced = 1'b0;

  // Test-pattern clear and DAC writes
  previous = tp_clear_pulses;
  wr("CMD", jd_const("JD_CMD_TP_CLEAR"));
  wait_cycles(2);
  check_eq("tp_clear pulses", tp_clear_pulses, previous + 1);
  previous = dac_write_pulses;
  wr("DAC_WORD", 32'h1_2345);
  wait_cycles(2);
  check_eq("no DAC write in loop mode", dac_write_pulses, previous);
  wr("SERVO_CTRL", jd_const("JD_SERVO_CTRL_DAC_MANUAL"));
  wr("DAC_WORD", 32'h5_4321);
  wait_cycles(2);
  check_eq("DAC write in manual mode", dac_write_pulses, previous + 1);
  check_eq("DAC word", 32'(servo_regs.dac_word), 32'h5_4321);
  wr("SERVO_CTRL", 0);

  // Coefficients land in the addressed set and phase
  wr("CTRL", 0);
  previous = coef_pulses;
  wr("COEF_ADDR", jd_const("JD_COEF_ADDR_SET") | (7 << jd_const("JD_COEF_ADDR_PHASE_SHIFT")) | 31);
  wr("COEF_DATA", 32'h0000_8001);
  wait_cycles(2);
  check_eq("coefficient pulses", coef_pulses, previous + 1);
  check_eq("coefficient set", 32'(last_coef.set), 1);
  check_eq("coefficient phase", 32'(last_coef.phase), 7);
  check_eq("coefficient tap", 32'(last_coef.tap), 31);
  check_eq("coefficient data", 32'(unsigned'(last_coef.data)), 32'h8001);
  wr("COEF_DATA", 32'h0000_0002);
  wait_cycles(2);
  check_eq("coefficient phase after the step", 32'(last_coef.phase), 8);
  check_eq("coefficient tap after the step", 32'(last_coef.tap), 0);

  // The time registers come from one cycle
  rd("TIME_SEC_LO", sec);
  rd("TIME_FRAC", frac);
  check_eq("latched fraction matches the seconds", frac, sec * 3);
  rd("TIME_NS", data);
  check_eq("latched ns matches the seconds", data, (sec * 5) & 32'h3FFF_FFFF);

endtask

// Count falling edges until irq_o rises, up to four holds
task automatic cycles_to_irq(output int n);
  n = 0;
  while (irq !== 1'b1 && n < 4 * jd_const("JD_IDLE_HOLD_CYCLES")) begin
    @(negedge clk);
    n++;
  end
endtask

// IDLE only after the units have been idle for the whole hold
task automatic unit_idle();
  logic [31:0] data;
  int hold = jd_const("JD_IDLE_HOLD_CYCLES");
  int waited;
  $display("tb_regs: IDLE after %0d idle cycles, drain and restarts", hold);

  // A unit busy without a drain raises no IDLE
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  stream_idle = 1'b0;
  wait_cycles(3);
  stream_idle = 1'b1;
  wait_cycles(3);
  rd("IRQ_STATUS", data);
  check_eq("no IDLE without a drain", data, 0);
  rd("STATUS", data);
  check_eq("idle again without a drain", data & jd_const("JD_STATUS_IDLE"),
           jd_const("JD_STATUS_IDLE"));

  // Streamer drains, then the hold runs from its last busy cycle
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  stream_idle = 1'b0;
  wr("CTRL", 0);
  wait_cycles(3);
  rd("STATUS", data);
  check_eq("not idle while the streamer drains", data & jd_const("JD_STATUS_IDLE"), 0);
  rd("IRQ_STATUS", data);
  check_eq("no IDLE during the drain", data, 0);
  wr("IRQ_ENABLE", jd_const("JD_IRQ_IDLE"));
  stream_idle = 1'b1;
  cycles_to_irq(waited);
  check_eq("cycles from the streamer's idle to IDLE", waited, hold);
  rd("STATUS", data);
  check_eq("idle after the drain", data & jd_const("JD_STATUS_IDLE"), jd_const("JD_STATUS_IDLE"));
  rd("IRQ_STATUS", data);
  check_eq("IDLE raised at the end of the drain", data, jd_const("JD_IRQ_IDLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));

  // ENABLE cleared with every unit idle
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("CTRL", 0);
  cycles_to_irq(waited);
  check_eq("cycles from ENABLE clear to IDLE", waited, hold);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));

  // A packer trace opening in the hold restarts it
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("CTRL", 0);
  wait_cycles(300);
  rd("STATUS", data);
  check_eq("not idle within the hold", data & jd_const("JD_STATUS_IDLE"), 0);
  packer_idle = 1'b0;
  wait_cycles(1);
  packer_idle = 1'b1;
  cycles_to_irq(waited);
  check_eq("cycles from the packer's idle to IDLE", waited, hold);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));

  // A capture busy in the last cycle of the hold restarts it
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("CTRL", 0);
  wait_cycles(hold - 1);
  check_true("irq_o low before the hold ends", irq === 1'b0);
  cap_idle = 1'b0;
  wait_cycles(1);
  cap_idle = 1'b1;
  cycles_to_irq(waited);
  check_eq("cycles from the capture's idle to IDLE", waited, hold);
  rd("IRQ_STATUS", data);
  check_eq("one IDLE after the restarts", data, jd_const("JD_IRQ_IDLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("IRQ_ENABLE", 0);
endtask

// Two STEP commands back to back, and busy in only one cycle of the transfer
task automatic unit_step_busy();
  logic [31:0] data;
  bit err, second_err;
  int previous;
  $display("tb_regs: STEP refusals decided in the setup cycle");
  wait_cycles(64);
  check_true("time base model idle", step_busy === 1'b0);

  // The second command arrives before the time base reports busy
  previous = step_pulses;
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_STEP"), err, 4'hF, 1'b1);
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_STEP"), second_err);
  check_true("first of two back-to-back steps refused", !err);
  check_true("second of two back-to-back steps accepted", second_err);
  wait_cycles(2);
  check_eq("one step from two back-to-back commands", step_pulses, previous + 1);
  rd("STATUS", data);
  check_eq("STEP_BUSY during the step", data & jd_const("JD_STATUS_STEP_BUSY"),
           jd_const("JD_STATUS_STEP_BUSY"));
  wait_cycles(64);
  rd("STATUS", data);
  check_eq("STEP_BUSY after the step", data & jd_const("JD_STATUS_STEP_BUSY"), 0);

  // Busy in the setup cycle only: refused
  previous = step_pulses;
  step_busy_forced = 1'b1;
  fork
    apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_STEP"), err);
    begin
      @access_ev;
      step_busy_forced = 1'b0;
    end
  join
  check_true("STEP accepted although busy in its setup cycle", err);
  wait_cycles(2);
  check_eq("no step for busy in the setup cycle", step_pulses, previous);

  // Busy from the access cycle on: accepted, held while the time base is busy, then taken once
  fork
    apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_STEP"), err);
    begin
      @access_ev;
      step_busy_forced = 1'b1;
    end
  join
  check_true("STEP refused for busy seen only in the access cycle", !err);
  wait_cycles(4);
  check_eq("no step taken while the time base is busy", step_pulses, previous);
  check_true("step request held while the time base is busy", sw_step.valid === 1'b1);
  rd("STATUS", data);
  check_eq("STEP_BUSY while the request is held", data & jd_const("JD_STATUS_STEP_BUSY"),
           jd_const("JD_STATUS_STEP_BUSY"));
  step_busy_forced = 1'b0;
  wait_cycles(2);
  check_eq("held step taken once the time base is free", step_pulses, previous + 1);
  check_true("step request dropped once taken", sw_step.valid === 1'b0);
  wait_cycles(64);
endtask

// One coefficient write into a set, refused or taken
task automatic coef_write_expect(string what, int set, bit refused);
  logic [31:0] base = (set != 0 ? jd_const("JD_COEF_ADDR_SET") : 0) | 32'h0A5;
  int previous = coef_pulses;
  bit err;
  wr("COEF_ADDR", base);
  apb_write(12'(jd_reg("COEF_DATA")), $urandom() & 32'hFFFF, err);
  wait_cycles(1);
  check_eq($sformatf("%s: PSLVERR", what), 32'(err), 32'(refused));
  check_eq($sformatf("%s: coefficient pulses", what), coef_pulses, previous + (refused ? 0 : 1));
  if (!refused) check_eq($sformatf("%s: set written", what), 32'(last_coef.set), set);
  expect_reg("COEF_ADDR", base + (refused ? 0 : 1));
endtask

task automatic expect_active_set(string what, int set);
  logic [31:0] data;
  rd("STATUS", data);
  check_eq(what, data & jd_const("JD_STATUS_ACTIVE_MF_SET"),
           set != 0 ? jd_const("JD_STATUS_ACTIVE_MF_SET") : 0);
endtask

// Coefficient writes against the sets of the launched pulse and the next pulse
task automatic unit_coef_sets();
  tb_cfg_t c, next;
  bit err;
  int previous;
  $display("tb_regs: coefficient writes against the launched and next pulses' sets");

  c = base_cfg();
  c.dc_cfg = 32'h30;
  write_cfg(c);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_and_check("arm on set 0", c);
  coef_write_expect("set 1 of the previous run's last pulse", 1, 1'b1);
  launch_and_check("launch on set 0", 1'b0, c);
  expect_active_set("active set 0", 0);
  coef_write_expect("set 0 in use", 0, 1'b1);
  coef_write_expect("set 1 free", 1, 1'b0);

  // Every set is refused while APPLY is pending
  next = c;
  next.dc_cfg = 32'h31;
  write_cfg(next);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  coef_write_expect("set 1 with APPLY pending", 1, 1'b1);

  // Launch n captures set 1 for pulse n + 1, and pulse n still loads set 0
  launch_and_check("switch to set 1", 1'b1, next);
  expect_active_set("active set 1", 1);
  coef_write_expect("set 0 of the launched pulse", 0, 1'b1);
  coef_write_expect("set 1 of the next pulse", 1, 1'b1);

  // Launch n + 1 in the setup cycle of a set 0 write: still refused
  wr("COEF_ADDR", 32'h0A5);
  previous = coef_pulses;
  fork
    apb_write(12'(jd_reg("COEF_DATA")), 32'h1357, err);
    begin
      @setup_ev;
      launch_now();
    end
  join
  wait_cycles(2);
  check_true("set 0 write in the launch cycle gave no PSLVERR", err);
  check_eq("set 0 write in the launch cycle: coefficient pulses", coef_pulses, previous);
  check_entry("copy at launch n + 1", ring_cur_idx, next, 1'b0, 1'b0, seq_current);
  coef_write_expect("set 0 after the launch on set 1", 0, 1'b0);
  coef_write_expect("set 1 in use", 1, 1'b1);

  // Switch back, and write set 1 in the cycle after the launch that frees it
  write_cfg(c);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  launch_and_check("switch back to set 0", 1'b1, c);
  coef_write_expect("set 1 of the launched pulse", 1, 1'b1);
  coef_write_expect("set 0 of the next pulse", 0, 1'b1);
  wr("COEF_ADDR", jd_const("JD_COEF_ADDR_SET") | 32'h0A5);
  previous = coef_pulses;
  fork
    launch_now();
    apb_write(12'(jd_reg("COEF_DATA")), 32'h2468, err);
  join
  wait_cycles(2);
  check_true("set 1 write in the cycle after the launch refused", !err);
  check_eq("set 1 write after the launch: coefficient pulses", coef_pulses, previous + 1);
  check_eq("set 1 write after the launch: set", 32'(last_coef.set), 1);
  check_eq("set 1 write after the launch: data", 32'(unsigned'(last_coef.data)), 32'h2468);

  // With ENABLE clear the launched pulse's set stays refused until IDLE, and every set is
  // writable after it
  wr("CTRL", 0);
  coef_write_expect("set 0 of the launched pulse with ENABLE clear", 0, 1'b1);
  coef_write_expect("set 1 free with ENABLE clear", 1, 1'b0);
  wait_idle("after the coefficient checks");
  coef_write_expect("set 0 after IDLE", 0, 1'b0);
  coef_write_expect("set 1 after IDLE", 1, 1'b0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Write COEF_DATA with a chosen setup cycle and report STATUS.IDLE as irq_o shows it there
task automatic coef_write_timed(input int delay, output bit err, output logic idle_at_setup);
  wait_cycles(delay);
  fork
    apb_write(12'(jd_reg("COEF_DATA")), 32'h0BAD, err);
    begin
      @setup_ev;
      idle_at_setup = irq;
    end
  join
endtask

// Coefficient writes during a drain, up to the cycle in which STATUS.IDLE rises
task automatic unit_coef_drain();
  tb_cfg_t c, next;
  int hold = jd_const("JD_IDLE_HOLD_CYCLES");
  int previous;
  bit err;
  logic idle_at_setup;
  $display("tb_regs: coefficient writes during a drain");

  // Launch on set 0 with set 1 applied for the next pulse
  c = base_cfg();
  c.dc_cfg = 32'h30;
  write_cfg(c);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_and_check("arm before the drain", c);
  next = c;
  next.dc_cfg = 32'h31;
  write_cfg(next);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  launch_and_check("launch before the drain", 1'b1, next);

  // Clear ENABLE while the launched pulse still waits for its window
  cap_idle = 1'b0;
  wr("CTRL", 0);
  coef_write_expect("set 0 of the launched pulse right after ENABLE clear", 0, 1'b1);
  coef_write_expect("set 1 of the next pulse right after ENABLE clear", 1, 1'b1);
  wait_cycles(200);
  coef_write_expect("set 0 of the launched pulse in the drain", 0, 1'b1);
  coef_write_expect("set 1 of the next pulse in the drain", 1, 1'b1);

  // Last setup cycle before IDLE rises: refused
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("IRQ_ENABLE", jd_const("JD_IRQ_IDLE"));
  wr("COEF_ADDR", 32'h0A5);
  previous = coef_pulses;
  cap_idle = 1'b1;
  coef_write_timed(hold - 2, err, idle_at_setup);
  wait_cycles(1);
  check_true("IDLE still 0 in the setup cycle before it rises", idle_at_setup === 1'b0);
  check_true("set 0 write in the last cycle of the drain gave no PSLVERR", err);
  check_eq("set 0 write in the last cycle of the drain: coefficient pulses", coef_pulses, previous);
  wait_idle("after the first drain");
  coef_write_expect("set 0 after the drain", 0, 1'b0);
  coef_write_expect("set 1 after the drain", 1, 1'b0);

  // First setup cycle with IDLE at 1: taken
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  cap_idle = 1'b0;
  wr("CTRL", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("COEF_ADDR", 32'h0A5);
  coef_write_expect("set 0 of the launched pulse in the second drain", 0, 1'b1);
  previous = coef_pulses;
  cap_idle = 1'b1;
  coef_write_timed(hold - 1, err, idle_at_setup);
  wait_cycles(1);
  check_true("IDLE already 1 in the setup cycle in which it rises", idle_at_setup === 1'b1);
  check_true("set 0 write in the cycle IDLE rises refused", !err);
  check_eq("set 0 write in the cycle IDLE rises: coefficient pulses", coef_pulses, previous + 1);
  wr("IRQ_ENABLE", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Shadow set as it stands after reset, from the header
function automatic tb_cfg_t reset_cfg();
  tb_cfg_t c;
  c.period_ns = reset_of("PERIOD_NS");
  c.period_frac = reset_of("PERIOD_FRAC");
  c.round_trip = reset_of("ROUND_TRIP_NS");
  c.win_offset = reset_of("WIN_OFFSET");
  c.win_length = reset_of("WIN_LENGTH");
  c.state_lo = reset_of("STATE_BASE_LO");
  c.state_hi = reset_of("STATE_BASE_HI");
  c.nco_inc = reset_of("NCO_INC");
  c.dc_cfg = reset_of("DC_CFG");
  c.fade = reset_of("FADE_THRESH");
  c.gauge = reset_of("GAUGE");
  c.filter = reset_of("FILTER");
  c.trace_start = reset_of("TRACE_START");
  c.trace_count = reset_of("TRACE_COUNT");
  c.trace_stride = reset_of("TRACE_STRIDE");
  c.gate_bins = reset_of("GATE_BINS");
  return c;
endfunction

// Apply a set at a launch and check the reason bits against the expected ones
task automatic apply_expect(string what, tb_cfg_t next, logic [3:0] want);
  logic [31:0] data;
  check_eq($sformatf("%s: bench verdict", what), 32'(expect_reasons(next)), 32'(want));
  write_cfg(next);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_APPLY"));
  launch_and_check(what, want == 0, next);
  if (want == 0) begin
    expect_apply_status($sformatf("%s: accepted", what), jd_const("JD_APPLY_STATUS_APPLY_OK"));
  end else begin
    expect_apply_status($sformatf("%s: rejected", what), jd_const("JD_APPLY_STATUS_APPLY_REJECTED")
                        | (32'(want) << jd_const("JD_APPLY_STATUS_APPLY_REASON_SHIFT")));
  end
endtask

// Window margin and trace-selection products near their limits
task automatic unit_check_limits();
  tb_cfg_t c;
  logic [3:0] window = 4'(jd_const("JD_REASON_WINDOW"));
  logic [3:0] trace = 4'(jd_const("JD_REASON_TRACE"));
  $display("tb_regs: window margin and trace selection limits");
  c = base_cfg();
  write_cfg(c);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_and_check("arm for the limits", c);

  // The reset set passes, one nanosecond less does not
  c = reset_cfg();
  apply_expect("reset set", c, 4'h0);
  c.period_ns = c.period_ns - 1;
  apply_expect("reset set one ns short", c, window);

  // A window that ends exactly at the next launch lacks its margin
  c = base_cfg();
  c.period_ns = 30_000;
  c.round_trip = 10_000;
  c.win_length = 4096;
  c.trace_count = 4096;
  c.win_offset = 32_000 - 4 * 4096;
  apply_expect("window ending at the next launch", c, window);
  c.win_offset = 32_000 - 4 * 4096 - 4;
  apply_expect("window with exactly one bin of margin", c, 4'h0);
  c.win_offset = 32_000 - 4 * 4096 - 3;
  apply_expect("window one sample short of its margin", c, window);

  // Selection spans with large counts and strides, in a window of the largest field value
  c = base_cfg();
  c.win_length = 32'h3_FFFF;
  c.trace_count = 513;
  c.trace_stride = 511;
  c.trace_start = 511;
  apply_expect("span 262143 in 262143 bins", c, window | trace);
  c.trace_start = 510;
  apply_expect("span 262142 in 262143 bins", c, window);
  c.trace_count = 512;
  c.trace_stride = 512;
  c.trace_start = 0;
  apply_expect("count 512 by stride 512", c, window);
  c.trace_count = 513;
  apply_expect("count 513 by stride 512", c, window | trace);
  c.trace_stride = 1024;
  apply_expect("count 513 by stride 1024", c, window | trace);
  c.trace_count = 1024;
  c.trace_stride = 256;
  c.trace_start = 255;
  apply_expect("count 1024 by stride 256 from 255", c, window | trace);
  c.trace_start = 254;
  apply_expect("count 1024 by stride 256 from 254", c, window);
  c.trace_count = 1025;
  c.trace_start = 0;
  apply_expect("count 1025 by stride 256", c, window | trace);
  c.trace_count = 32'h3_FFFF;
  c.trace_stride = 1;
  apply_expect("largest count from 0", c, window);
  c.trace_start = 1;
  apply_expect("largest count from 1", c, window | trace);
  c.trace_count = 2;
  c.trace_stride = 32'h3_FFFF;
  c.trace_start = 0;
  apply_expect("two bins at the largest stride", c, window | trace);
  c.trace_count = 1;
  c.trace_start = 32'h3_FFFE;
  apply_expect("one bin at the last start", c, window);

  // Full window with every bin selected
  c = reset_cfg();
  apply_expect("reset set again", c, 4'h0);
  c.trace_start = 1;
  apply_expect("full selection from bin 1", c, trace);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle("after the limits");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// STATUS.IDLE reads 1 from the first ready cycle after reset while the units still report busy
task automatic unit_reset_idle();
  logic [31:0] data;
  bit err;
  logic ready_at_setup;
  $display("tb_regs: STATUS.IDLE in the first cycles after reset");
  for (int delay = 0; delay < 4; delay++) begin
    cap_idle = 1'b0;
    stream_idle = 1'b0;
    packer_idle = 1'b0;
    apply_reset(5);
    wait_cycles(delay);
    fork
      apb_read(12'(jd_reg("STATUS")), data, err);
      begin
        @setup_ev;
        ready_at_setup = pready;
      end
    join
    check_true($sformatf("setup %0d cycles after the first ready cycle is a ready cycle", delay),
               ready_at_setup === 1'b1);
    check_true($sformatf("STATUS read %0d cycles into the ready state gave PSLVERR", delay), !err);
    check_eq($sformatf("STATUS.IDLE read %0d cycles into the ready state, units busy", delay),
             data & jd_const("JD_STATUS_IDLE"), jd_const("JD_STATUS_IDLE"));
    cap_idle = 1'b1;
    stream_idle = 1'b1;
    packer_idle = 1'b1;
  end
  wait_cycles(4);
  rd("STATUS", data);
  check_eq("STATUS.IDLE once the units are idle", data & jd_const("JD_STATUS_IDLE"),
           jd_const("JD_STATUS_IDLE"));
endtask

// Sequence numbers across ARMs that follow launches
task automatic unit_arm_seq();
  tb_cfg_t c;
  logic [31:0] data;
  logic [SeqWidth-1:0] last_launch, seq_before;
  $display("tb_regs: sequence numbers across ARMs after launches");

  // Re-arm after the launches and the drain of the previous run
  c = base_cfg();
  c.gauge = 12;
  write_cfg(c);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  last_launch = seq_launched;
  seq_before = ring[ring_cur_idx].seq;
  check_eq("entry before the re-arm is one above the last launch", 32'(seq_before),
           32'(SeqWidth'(last_launch + 1)));
  arm_and_check("re-arm after a drain", c);
  check_eq("re-arm after a drain keeps the current number", 32'(ring[ring_cur_idx].seq),
           32'(seq_before));
  launch_and_check("first launch after the re-arm", 1'b0, c);
  check_eq("first launch after the re-arm follows the last launch", 32'(seq_launched),
           32'(SeqWidth'(last_launch + 1)));

  // Launch past a full turn of the ring, then disarm
  for (int n = 0; n < 5; n++) launch_and_check($sformatf("launch %0d of the turn", n), 1'b0, c);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wait_cycles(2);

  // Arm refused by the scheduler, then accepted, with no launch in between
  c.win_offset = 600;
  write_cfg(c);
  last_launch = seq_launched;
  seq_before = ring[ring_cur_idx].seq;
  refuse_next_arm = 1'b1;
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  rd("APPLY_STATUS", data);
  check_eq("scheduler refused the ARM after launches", data & 32'h300,
           jd_const("JD_APPLY_STATUS_ARM_REFUSED"));
  check_entry("entry after the refused ARM", ring_cur_idx, c, 1'b1, 1'b1, seq_current);
  check_eq("refused ARM keeps the current number", 32'(ring[ring_cur_idx].seq), 32'(seq_before));
  c.gauge = 13;
  write_cfg(c);
  arm_and_check("ARM after the refused one", c);
  check_eq("ARM after the refused one keeps the current number", 32'(ring[ring_cur_idx].seq),
           32'(seq_before));
  launch_and_check("first launch after the refused ARM", 1'b0, c);
  check_eq("first launch after the refused ARM follows the last launch", 32'(seq_launched),
           32'(SeqWidth'(last_launch + 1)));

  // Leave the block disarmed and disabled
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle("after the sequence checks");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

task automatic run_unit();
  logic [31:0] data;
  apply_reset(5);
  wait_cycles(4);
  rd("STATUS", data);
  check_eq("IDLE right after reset", data & jd_const("JD_STATUS_IDLE"), jd_const("JD_STATUS_IDLE"));
  unit_reset_idle();
  unit_apply();
  unit_arm();
  unit_timing_frozen();
  unit_write_refusal();
  unit_counters();
  unit_commands();
  unit_step_busy();
  unit_idle();
  unit_coef_sets();
  unit_coef_drain();
  unit_check_limits();
  unit_arm_seq();
endtask

// ARM decisions that settle a pending APPLY

// Decision cycle D of a taken ARM, counted from its access cycle A. D is A + 1 with nothing close
// ahead. A shadow write taken in A - 2 moves it to A + 2 (four cycles after that write), and so
// does a launch in A - 3 (five cycles after the launch).
localparam int DecisionSettled = 1;
localparam int DecisionBehind = 2;

// Transfers placed behind an ARM, from A + 2 to A + 13
localparam int DecisionSweep = 12;

// Arm, then run one more transfer with its setup cycle in A + 1 + delay and its access cycle
// in A + 2 + delay
task automatic arm_then(input int delay, input bit write, input string name, input logic [31:0] data,
                        output logic [31:0] rdata, output bit err);
  logic [31:0] unused;
  bit arm_err;
  apb_xfer(1'b1, 12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), 4'hF, unused, arm_err, delay == 0);
  checks++;
  if (arm_err) fail("ARM with ENABLE set and the scheduler disarmed answered with PSLVERR");
  if (delay > 1) wait_cycles(delay - 1);
  apb_xfer(write, 12'(jd_reg(name)), data, 4'hF, rdata, err);
endtask

// The same with a GAUGE write taken in A - 2
task automatic gauge_arm_then(input logic [31:0] gauge, input int delay, input bit write,
                              input string name, input logic [31:0] data,
                              output logic [31:0] rdata, output bit err);
  logic [31:0] unused;
  bit gauge_err;
  apb_xfer(1'b1, 12'(jd_reg("GAUGE")), gauge, 4'hF, unused, gauge_err, 1'b1);
  checks++;
  if (gauge_err) fail("GAUGE write right ahead of the ARM answered with PSLVERR");
  arm_then(delay, write, name, data, rdata, err);
endtask

// The same after re-arming on the passing set: the test set is written, then DISARM, APPLY and ARM
// follow back to back with a launch in the cycle after the DISARM's access cycle, that is in A - 3
task automatic launch_arm_then(input tb_cfg_t good, input tb_cfg_t test_set, input int delay,
                               input bit write, input string name, input logic [31:0] data,
                               output logic [31:0] rdata, output bit err);
  logic [31:0] unused, status;
  bit disarm_err, apply_err;
  write_cfg(good);
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(16);
  rd("STATUS", status);
  check_eq("re-armed ahead of the launch", status & jd_const("JD_STATUS_ARMED"),
           jd_const("JD_STATUS_ARMED"));
  current = good;
  seq_current = ring[ring_cur_idx].seq;
  write_cfg(test_set);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  fork
    begin
      apb_xfer(1'b1, 12'(jd_reg("CMD")), jd_const("JD_CMD_DISARM"), 4'hF, unused, disarm_err, 1'b1);
      apb_xfer(1'b1, 12'(jd_reg("CMD")), jd_const("JD_CMD_APPLY"), 4'hF, unused, apply_err, 1'b1);
      arm_then(delay, write, name, data, rdata, err);
    end
    begin
      @access_ev;
      @(negedge clk);
      launch_now();
    end
  join
  check_true("DISARM or APPLY ahead of the ARM answered with PSLVERR", !disarm_err && !apply_err);
endtask

// Leave a set behind a pending APPLY, with every interrupt bit cleared
task automatic pend_apply(string what, tb_cfg_t c);
  logic [31:0] data;
  write_cfg(c);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  rd("STATUS", data);
  check_eq($sformatf("%s: APPLY pending", what), data & jd_const("JD_STATUS_APPLY_PENDING"),
           jd_const("JD_STATUS_APPLY_PENDING"));
endtask

// Reset the block when an APPLY is still pending, so that the next trial starts unlocked
task automatic unlock(string what);
  logic [31:0] data;
  rd("STATUS", data);
  if ((data & jd_const("JD_STATUS_APPLY_PENDING")) == 0) return;
  fail($sformatf("%s: APPLY still pending, block reset to go on", what));
  apply_reset(5);
  wait_cycles(4);
  seq_current = 0;
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
endtask

// Outcome of an ARM refused on the checks of a pending set
task automatic expect_rejected_by_arm(string what, logic [3:0] reasons);
  logic [31:0] data;
  logic [31:0] both = jd_const("JD_IRQ_REJECTED") | jd_const("JD_IRQ_ARM_REFUSED");
  rd("APPLY_STATUS", data);
  check_eq($sformatf("%s: APPLY_STATUS", what), data,
           apply_rejected_status(reasons) | arm_refused_status(reasons));
  rd("IRQ_STATUS", data);
  check_eq($sformatf("%s: APPLY and ARM interrupts", what),
           data & (both | jd_const("JD_IRQ_APPLIED")), both);
  rd("STATUS", data);
  check_eq($sformatf("%s: APPLY_PENDING and ARMED", what),
           data & (jd_const("JD_STATUS_APPLY_PENDING") | jd_const("JD_STATUS_ARMED")), 0);
endtask

// Count falling edges from the access cycle of an ARM until irq_o rises, with the ARM right
// behind a GAUGE write when behind is set
task automatic arm_to_irq(input bit behind, input logic [31:0] gauge, output int n);
  logic [31:0] unused;
  bit err;
  n = -1;
  fork
    begin
      if (behind) apb_xfer(1'b1, 12'(jd_reg("GAUGE")), gauge, 4'hF, unused, err, 1'b1);
      apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
    end
    begin
      @access_ev;
      if (behind) @access_ev;
      n = 0;
      while (irq !== 1'b1 && n < 20) begin
        @(negedge clk);
        n++;
      end
      if (irq !== 1'b1) n = -1;
    end
  join
endtask

// Refused ARM right behind a shadow write with no APPLY pending: D found with a W1C, and an APPLY in D
task automatic apply_arm_behind_write();
  tb_cfg_t bad;
  logic [3:0] reasons;
  logic [31:0] data, apply_fields;
  logic [31:0] kept = '0;
  bit err;
  int found = -1;
  int refused_irq;
  $display("tb_regs: refused ARM right behind a shadow write, with no APPLY pending");
  bad = base_cfg();
  bad.gauge = 0;
  write_cfg(bad);
  reasons = expect_reasons(bad);
  check_eq("failing set fails the range check only", 32'(reasons), jd_const("JD_REASON_RANGE"));
  rd("APPLY_STATUS", data);
  apply_fields = data & 32'hFF;

  // A W1C in access cycle a keeps ARM_REFUSED when the event falls in a or later. Alternate two
  // failing gauges so that every GAUGE write changes the shadow set.
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
    gauge_arm_then(delay % 2 == 0 ? 300 : 0, delay, 1'b1, "IRQ_STATUS",
                   jd_const("JD_IRQ_ARM_REFUSED"), data, err);
    wait_cycles(16);
    rd("IRQ_STATUS", data);
    kept[delay] = (data & jd_const("JD_IRQ_ARM_REFUSED")) != 0;
    if (kept[delay]) found = delay + 2;
    rd("APPLY_STATUS", data);
    check_eq($sformatf("ARM %0d behind a GAUGE write: APPLY_STATUS", delay), data,
             apply_fields | arm_refused_status(reasons));
  end
  $display("tb_regs: ARM_REFUSED kept by a W1C in access cycle A + 2 + d, d = %0d down to 0: %b",
           DecisionSweep - 1, kept[DecisionSweep-1:0]);
  if (found < 0) $display("tb_regs: ARM right behind a shadow write decided before A + 2");
  else $display("tb_regs: ARM right behind a shadow write decided in A + %0d", found);
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    check_eq($sformatf("ARM_REFUSED kept by a W1C in access cycle A + %0d", delay + 2),
             32'(kept[delay]), 32'(delay + 2 <= DecisionBehind));
  end

  // The event shows on irq_o from D + 1
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("IRQ_ENABLE", jd_const("JD_IRQ_ARM_REFUSED"));
  arm_to_irq(1'b1, 300, refused_irq);
  wr("IRQ_ENABLE", 0);
  check_eq("irq_o on ARM_REFUSED behind a shadow write, cycles after A", refused_irq,
           DecisionBehind + 1);

  // An APPLY in D stays pending, and the next ARM rejects it
  wr("GAUGE", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  gauge_arm_then(300, DecisionBehind - 2, 1'b1, "CMD", jd_const("JD_CMD_APPLY"), data, err);
  check_true("APPLY in D answered with PSLVERR", !err);
  wait_cycles(16);
  rd("IRQ_STATUS", data);
  check_eq("APPLY in D with none pending: interrupts", data & 7, jd_const("JD_IRQ_ARM_REFUSED"));
  rd("STATUS", data);
  check_eq("APPLY in D with none pending: pending afterwards",
           data & jd_const("JD_STATUS_APPLY_PENDING"), jd_const("JD_STATUS_APPLY_PENDING"));
  rd("APPLY_STATUS", data);
  check_eq("APPLY in D with none pending: APPLY_STATUS", data,
           apply_fields | arm_refused_status(reasons));
  wr_refused("GAUGE", 1);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(16);
  expect_rejected_by_arm("ARM behind the APPLY written in D", reasons);
  unlock("APPLY in D with none pending");
  wr("GAUGE", 0);
endtask

// Refused ARM with a pending APPLY and nothing close ahead, so D = A + 1
task automatic apply_arm_settled();
  tb_cfg_t bad;
  logic [3:0] reasons;
  logic [31:0] data, both;
  logic [31:0] taken = '0;
  bit err;
  int found = -1;
  int refused_irq, rejected_irq;
  $display("tb_regs: refused ARM that rejects the pending APPLY, nothing close ahead");
  both = jd_const("JD_IRQ_REJECTED") | jd_const("JD_IRQ_ARM_REFUSED");
  bad = base_cfg();
  bad.gauge = 0;
  reasons = expect_reasons(bad);

  // A shadow write is refused up to a setup cycle of D and taken from D + 1
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    pend_apply($sformatf("shadow write %0d behind", delay), bad);
    arm_then(delay, 1'b1, "GAUGE", bad.gauge, data, err);
    wait_cycles(16);
    expect_rejected_by_arm($sformatf("shadow write %0d behind", delay), reasons);
    taken[delay] = !err;
    if (!err && found < 0) found = delay;
    unlock($sformatf("shadow write %0d behind", delay));
  end
  $display("tb_regs: shadow write taken with setup cycle A + 1 + d, d = %0d down to 0: %b",
           DecisionSweep - 1, taken[DecisionSweep-1:0]);
  if (found < 0) $display("tb_regs: pending APPLY not settled by A + %0d", DecisionSweep);
  else $display("tb_regs: pending APPLY settled in A + %0d", found);
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    check_eq($sformatf("shadow write with setup cycle A + %0d taken", delay + 1),
             32'(taken[delay]), 32'(delay + 1 > DecisionSettled));
  end

  // APPLY_PENDING reads 1 up to D and 0 from D + 1
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    pend_apply($sformatf("STATUS read %0d behind", delay), bad);
    arm_then(delay, 1'b0, "STATUS", 0, data, err);
    check_eq($sformatf("APPLY_PENDING read with setup cycle A + %0d", delay + 1),
             data & jd_const("JD_STATUS_APPLY_PENDING"),
             delay + 1 <= DecisionSettled ? jd_const("JD_STATUS_APPLY_PENDING") : 0);
    wait_cycles(16);
    unlock($sformatf("STATUS read %0d behind", delay));
  end

  // A W1C in A + 2 or later follows both events and clears them
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    pend_apply($sformatf("W1C %0d behind", delay), bad);
    arm_then(delay, 1'b1, "IRQ_STATUS", both, data, err);
    wait_cycles(16);
    rd("IRQ_STATUS", data);
    check_eq($sformatf("REJECTED and ARM_REFUSED after a W1C in access cycle A + %0d", delay + 2),
             data & both, delay + 2 <= DecisionSettled ? both : 0);
    unlock($sformatf("W1C %0d behind", delay));
  end

  // Both events show on irq_o from D + 1
  pend_apply("irq_o on REJECTED", bad);
  wr("IRQ_ENABLE", jd_const("JD_IRQ_REJECTED"));
  arm_to_irq(1'b0, 0, rejected_irq);
  unlock("irq_o on REJECTED");
  pend_apply("irq_o on ARM_REFUSED", bad);
  wr("IRQ_ENABLE", jd_const("JD_IRQ_ARM_REFUSED"));
  arm_to_irq(1'b0, 0, refused_irq);
  wr("IRQ_ENABLE", 0);
  unlock("irq_o on ARM_REFUSED");
  $display("tb_regs: irq_o rises in A + %0d on REJECTED and in A + %0d on ARM_REFUSED, -1 for none",
           rejected_irq, refused_irq);
  check_eq("irq_o on REJECTED, cycles after A", rejected_irq, DecisionSettled + 1);
  check_eq("irq_o on ARM_REFUSED, cycles after A", refused_irq, DecisionSettled + 1);

  // An APPLY after D stays pending, and the next ARM rejects it
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    pend_apply($sformatf("APPLY %0d behind", delay), bad);
    arm_then(delay, 1'b1, "CMD", jd_const("JD_CMD_APPLY"), data, err);
    check_true($sformatf("APPLY in access cycle A + %0d answered with PSLVERR", delay + 2), !err);
    wait_cycles(16);
    rd("IRQ_STATUS", data);
    check_eq($sformatf("APPLY in access cycle A + %0d: interrupts", delay + 2),
             data & (both | jd_const("JD_IRQ_APPLIED")), both);
    rd("STATUS", data);
    check_eq($sformatf("APPLY in access cycle A + %0d: pending afterwards", delay + 2),
             data & jd_const("JD_STATUS_APPLY_PENDING"), jd_const("JD_STATUS_APPLY_PENDING"));
    if ((data & jd_const("JD_STATUS_APPLY_PENDING")) != 0) begin
      wr_refused("GAUGE", 7);
      wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
      wr("CMD", jd_const("JD_CMD_ARM"));
      wait_cycles(16);
      expect_rejected_by_arm($sformatf("ARM behind the APPLY in A + %0d", delay + 2), reasons);
    end
    unlock($sformatf("APPLY %0d behind", delay));
  end

  // APPLY and ARM in one write: the APPLY is pending at D and rejected there
  pend_apply("APPLY and ARM in one write", bad);
  wr("CMD", jd_const("JD_CMD_APPLY") | jd_const("JD_CMD_ARM"));
  wait_cycles(16);
  expect_rejected_by_arm("APPLY and ARM in one write", reasons);
  unlock("APPLY and ARM in one write");
endtask

// Pending APPLY at an ARM three cycles behind a launch, so D = A + 2, with transfers placed around D
task automatic apply_arm_after_launch();
  tb_cfg_t good, bad, next;
  logic [3:0] reasons;
  logic [31:0] data, both;
  logic [31:0] kept = '0, taken = '0;
  bit err;
  $display("tb_regs: refused ARM three cycles behind a launch, with an APPLY pending");
  both = jd_const("JD_IRQ_REJECTED") | jd_const("JD_IRQ_ARM_REFUSED");
  good = base_cfg();
  bad = good;
  bad.gauge = 0;
  reasons = expect_reasons(bad);

  // Both events fall in D: a W1C in D keeps them and one in D + 1 clears them
  for (int delay = 0; delay < 4; delay++) begin
    launch_arm_then(good, bad, delay, 1'b1, "IRQ_STATUS", both, data, err);
    wait_cycles(16);
    rd("IRQ_STATUS", data);
    kept[delay] = (data & both) == both;
    check_eq($sformatf("behind a launch: REJECTED and ARM_REFUSED after a W1C in A + %0d",
                       delay + 2), data & both, delay + 2 <= DecisionBehind ? both : 0);
    expect_apply_status($sformatf("behind a launch, W1C in A + %0d: APPLY_STATUS[7:0]", delay + 2),
                        apply_rejected_status(reasons));
    unlock($sformatf("behind a launch, W1C %0d behind", delay));
  end
  $display("tb_regs: behind a launch, both events kept by a W1C in A + 2 + d, d = 3 down to 0: %b",
           kept[3:0]);

  // A shadow write is refused up to a setup cycle of D and taken from D + 1
  for (int delay = 0; delay < 4; delay++) begin
    launch_arm_then(good, bad, delay, 1'b1, "GAUGE", bad.gauge, data, err);
    taken[delay] = !err;
    check_eq($sformatf("behind a launch: shadow write with setup cycle A + %0d taken", delay + 1),
             32'(!err), 32'(delay + 1 > DecisionBehind));
    wait_cycles(16);
    expect_rejected_by_arm($sformatf("behind a launch, shadow write %0d behind", delay), reasons);
    unlock($sformatf("behind a launch, shadow write %0d behind", delay));
  end
  $display("tb_regs: behind a launch, shadow write taken with setup cycle A + 1 + d, d = 3 down to 0: %b",
           taken[3:0]);

  // APPLY_PENDING reads 1 up to D and 0 from D + 1
  for (int delay = 0; delay < 4; delay++) begin
    launch_arm_then(good, bad, delay, 1'b0, "STATUS", 0, data, err);
    check_eq($sformatf("behind a launch: APPLY_PENDING read with setup cycle A + %0d", delay + 1),
             data & jd_const("JD_STATUS_APPLY_PENDING"),
             delay + 1 <= DecisionBehind ? jd_const("JD_STATUS_APPLY_PENDING") : 0);
    wait_cycles(16);
    unlock($sformatf("behind a launch, STATUS read %0d behind", delay));
  end

  // An APPLY in D stays pending while the earlier one is rejected, and the next ARM rejects it
  launch_arm_then(good, bad, DecisionBehind - 2, 1'b1, "CMD", jd_const("JD_CMD_APPLY"), data, err);
  check_true("behind a launch: APPLY in D answered with PSLVERR", !err);
  wait_cycles(16);
  rd("IRQ_STATUS", data);
  check_eq("behind a launch, APPLY in D: interrupts", data & 7, both);
  rd("APPLY_STATUS", data);
  check_eq("behind a launch, APPLY in D: APPLY_STATUS", data,
           apply_rejected_status(reasons) | arm_refused_status(reasons));
  rd("STATUS", data);
  check_eq("behind a launch, APPLY in D: pending afterwards",
           data & (jd_const("JD_STATUS_APPLY_PENDING") | jd_const("JD_STATUS_ARMED")),
           jd_const("JD_STATUS_APPLY_PENDING"));
  wr_refused("GAUGE", 1);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(16);
  expect_rejected_by_arm("behind a launch, ARM after the APPLY in D", reasons);
  unlock("behind a launch, APPLY in D");

  // An accepted ARM consumes the pending APPLY in D, and an APPLY in D waits for the next launch
  good.gauge = 9;
  next = good;
  next.gauge = 10;
  for (int delay = 0; delay < 2; delay++) begin
    launch_arm_then(good, next, delay, 1'b1, "IRQ_STATUS", jd_const("JD_IRQ_APPLIED"), data, err);
    wait_cycles(16);
    rd("IRQ_STATUS", data);
    check_eq($sformatf("behind a launch: APPLIED after a W1C in A + %0d", delay + 2),
             data & 7, delay + 2 <= DecisionBehind ? jd_const("JD_IRQ_APPLIED") : 0);
    wr("CMD", jd_const("JD_CMD_DISARM"));
  end
  launch_arm_then(good, next, DecisionBehind - 2, 1'b1, "CMD", jd_const("JD_CMD_APPLY"), data, err);
  wait_cycles(16);
  rd("APPLY_STATUS", data);
  check_eq("behind a launch, accepted ARM with an APPLY in D: APPLY_STATUS", data,
           jd_const("JD_APPLY_STATUS_APPLY_OK") | jd_const("JD_APPLY_STATUS_ARM_OK"));
  rd("STATUS", data);
  check_eq("behind a launch, accepted ARM with an APPLY in D: pending and armed",
           data & (jd_const("JD_STATUS_APPLY_PENDING") | jd_const("JD_STATUS_ARMED")),
           jd_const("JD_STATUS_APPLY_PENDING") | jd_const("JD_STATUS_ARMED"));
  current = next;
  seq_current = ring[ring_cur_idx].seq;
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  launch_and_check("launch after the APPLY in D", 1'b1, next);
  rd("IRQ_STATUS", data);
  check_eq("APPLY from D captured at the launch: interrupts", data & 7, jd_const("JD_IRQ_APPLIED"));
  rd("STATUS", data);
  check_eq("APPLY from D captured at the launch: pending", data & jd_const("JD_STATUS_APPLY_PENDING"), 0);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  write_cfg(base_cfg());
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// An accepted ARM with nothing close ahead consumes the pending APPLY in A + 1
task automatic apply_arm_accepted();
  tb_cfg_t good;
  logic [31:0] data;
  logic [31:0] taken = '0;
  bit err;
  $display("tb_regs: accepted ARM that consumes the pending APPLY, nothing close ahead");
  good = base_cfg();
  good.gauge = 9;
  for (int delay = 0; delay < DecisionSweep; delay++) begin
    pend_apply($sformatf("accepted ARM, shadow write %0d behind", delay), good);
    arm_then(delay, 1'b1, "GAUGE", good.gauge, data, err);
    taken[delay] = !err;
    check_eq($sformatf("accepted ARM: shadow write with setup cycle A + %0d taken", delay + 1),
             32'(!err), 32'(delay + 1 > DecisionSettled));
    wait_cycles(16);
    rd("APPLY_STATUS", data);
    check_eq($sformatf("accepted ARM, shadow write %0d behind: APPLY_STATUS", delay), data,
             jd_const("JD_APPLY_STATUS_APPLY_OK") | jd_const("JD_APPLY_STATUS_ARM_OK"));
    rd("IRQ_STATUS", data);
    check_eq($sformatf("accepted ARM, shadow write %0d behind: interrupts", delay), data & 7,
             jd_const("JD_IRQ_APPLIED"));
    wr("CMD", jd_const("JD_CMD_DISARM"));
    unlock($sformatf("accepted ARM, shadow write %0d behind", delay));
  end
  $display("tb_regs: accepted ARM, shadow write taken with setup cycle A + 1 + d, d = %0d down to 0: %b",
           DecisionSweep - 1, taken[DecisionSweep-1:0]);
endtask

// An ARM refused while an earlier one is in progress leaves the APPLY pending
task automatic apply_arm_in_progress();
  tb_cfg_t good, bad;
  logic [31:0] data;
  bit err;
  $display("tb_regs: ARM refused while another ARM is in progress");
  good = base_cfg();
  bad = good;
  bad.gauge = 0;
  write_cfg(good);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  seq_current = ring[ring_cur_idx].seq;

  // Write the failing set, APPLY it and ARM again before the scheduler answers the first ARM
  wr("CMD", jd_const("JD_CMD_ARM"));
  wr("GAUGE", bad.gauge);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true("scheduler model still arming at the second ARM", sched_status.armed === 1'b0);
  check_true("ARM while an ARM is in progress gave no PSLVERR", err);
  rd("STATUS", data);
  check_eq("APPLY pending behind the refused second ARM", data & jd_const("JD_STATUS_APPLY_PENDING"),
           jd_const("JD_STATUS_APPLY_PENDING"));
  rd("IRQ_STATUS", data);
  check_eq("second ARM refused without a rejection", data & 7, jd_const("JD_IRQ_ARM_REFUSED"));
  rd("APPLY_STATUS", data);
  check_eq("APPLY_STATUS after the refused second ARM", data & 32'hFF00,
           jd_const("JD_APPLY_STATUS_ARM_REFUSED"));

  // The first ARM arms the scheduler, and the launch rejects the pending set
  wait_cycles(16);
  rd("STATUS", data);
  check_eq("armed with the APPLY still pending",
           data & (jd_const("JD_STATUS_APPLY_PENDING") | jd_const("JD_STATUS_ARMED")),
           jd_const("JD_STATUS_APPLY_PENDING") | jd_const("JD_STATUS_ARMED"));
  current = good;
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  launch_and_check("launch with the failing set pending", 1'b0, good);
  rd("IRQ_STATUS", data);
  check_eq("failing set rejected at the launch", data & 7, jd_const("JD_IRQ_REJECTED"));
  expect_apply_status("APPLY_STATUS after the launch",
                      apply_rejected_status(4'(jd_const("JD_REASON_RANGE"))));
  wr("CMD", jd_const("JD_CMD_DISARM"));
  write_cfg(good);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

task automatic run_apply_arm();
  apply_reset(5);
  wait_cycles(4);
  seq_current = 0;
  current = base_cfg();
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  apply_arm_behind_write();
  apply_arm_settled();
  apply_arm_after_launch();
  apply_arm_accepted();
  apply_arm_in_progress();
  wr("CTRL", 0);
  wait_idle("after the ARM decisions");
endtask

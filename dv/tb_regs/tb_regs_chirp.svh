// Control unit test of the chirp and compression registers

// Chirp and compression fields of a shadow set
typedef struct {
  int unsigned f0;
  int unsigned rate;
  int unsigned chirp_bins;
  int unsigned dac_amp;
  int unsigned comp_bins;
  int unsigned comp_set;
  int unsigned comp_shift;
} tb_chirp_t;

string chirp_shadow_regs[7] = '{
  "CHIRP_F0", "CHIRP_RATE", "CHIRP_BINS", "DAC_AMP", "COMP_BINS", "COMP_SET", "COMP_SHIFT"
};

tb_chirp_t current_chirp;
bit chirp_mode = 1'b0;

// Coefficient writes seen on the compressor port
int h_pulses = 0;
h_wr_t last_h;

always @(posedge clk) begin
  if (rst_n && h_wr.valid) begin
    h_pulses++;
    last_h = h_wr;
  end
end

function automatic tb_chirp_t base_chirp();
  tb_chirp_t k;
  k.f0 = 32'hF000_0000;
  k.rate = 32'h0010_0000;
  k.chirp_bins = 256;
  k.dac_amp = 3000;
  k.comp_bins = 256;
  k.comp_set = 0;
  k.comp_shift = 18;
  return k;
endfunction

function automatic tb_chirp_t reset_chirp();
  tb_chirp_t k;
  k.f0 = reset_of("CHIRP_F0");
  k.rate = reset_of("CHIRP_RATE");
  k.chirp_bins = reset_of("CHIRP_BINS");
  k.dac_amp = reset_of("DAC_AMP");
  k.comp_bins = reset_of("COMP_BINS");
  k.comp_set = reset_of("COMP_SET");
  k.comp_shift = reset_of("COMP_SHIFT");
  return k;
endfunction

task automatic write_chirp(tb_chirp_t k);
  wr("CHIRP_F0", k.f0);
  wr("CHIRP_RATE", k.rate);
  wr("CHIRP_BINS", k.chirp_bins);
  wr("DAC_AMP", k.dac_amp);
  wr("COMP_BINS", k.comp_bins);
  wr("COMP_SET", k.comp_set);
  wr("COMP_SHIFT", k.comp_shift);
endtask

function automatic void check_chirp_entry(string what, ring_idx_t idx, tb_chirp_t k);
  ring_entry_t e = ring[idx];
  check_eq($sformatf("%s: chirp_f0", what), unsigned'(e.cfg.chirp_f0), k.f0);
  check_eq($sformatf("%s: chirp_rate", what), unsigned'(e.cfg.chirp_rate), k.rate);
  check_eq($sformatf("%s: chirp_bins", what), 32'(e.cfg.chirp_bins), k.chirp_bins & 32'h3FF);
  check_eq($sformatf("%s: dac_amp", what), 32'(e.cfg.dac_amp), k.dac_amp & 32'h1FFF);
  check_eq($sformatf("%s: comp_bins", what), 32'(e.cfg.comp_bins), k.comp_bins & 32'h3FF);
  check_eq($sformatf("%s: comp_set", what), 32'(e.cfg.comp_set), k.comp_set & 1);
  check_eq($sformatf("%s: comp_shift", what), 32'(e.cfg.comp_shift), k.comp_shift & 32'h1F);
endfunction

// Fields whose change reinitializes a chirp-mode pulse
function automatic logic chirp_differs(tb_chirp_t a, tb_chirp_t b);
  return a.f0 != b.f0 || a.rate != b.rate || (a.chirp_bins & 32'h3FF) != (b.chirp_bins & 32'h3FF)
      || (a.comp_bins & 32'h3FF) != (b.comp_bins & 32'h3FF) || (a.comp_set & 1) != (b.comp_set & 1);
endfunction

// Expected check outcome in chirp mode, written from the chirp section of the specification
function automatic logic [3:0] expect_chirp_reasons(tb_cfg_t c, tb_chirp_t k);
  logic [3:0] r = expect_reasons(c);
  longint f0 = longint'(int'(k.f0));
  longint rate = longint'(int'(k.rate));
  longint length = longint'(k.chirp_bins & 32'h3FF);
  longint comp = longint'(k.comp_bins & 32'h3FF);
  longint shift = longint'(k.comp_shift & 32'h1F);
  longint limit = longint'(jd_const("JD_MAX_SWEEP_OFFSET"));
  longint sweep = 64 * f0 + rate * length;
  longint extent;
  extent = (longint'(c.win_offset) + 4 * (longint'(c.win_length) + comp
      + longint'(jd_const("JD_COMP_HOP_BINS"))) + 4) * 15;
  r[1] = c.win_length % jd_const("JD_WIN_LENGTH_STEP") != 0 || c.win_length == 0
      || c.win_length > jd_const("JD_MAX_WIN_LENGTH") || extent > 16 * longint'(c.period_ns);
  if (length < jd_const("JD_MIN_CHIRP_BINS") || length > jd_const("JD_MAX_CHIRP_BINS")
      || comp < jd_const("JD_MIN_COMP_BINS") || comp > jd_const("JD_MAX_COMP_BINS")
      || shift < jd_const("JD_MIN_COMP_SHIFT") || f0 > limit || f0 < -limit
      || sweep > 64 * limit || sweep < -64 * limit) begin
    r[3] = 1'b1;
  end
  return r;
endfunction

function automatic logic [3:0] expect_mode_reasons(tb_cfg_t c, tb_chirp_t k);
  return chirp_mode ? expect_chirp_reasons(c, k) : expect_reasons(c);
endfunction

// Change the launch mode the way software must, with ENABLE clear and the drain over
task automatic set_mode(bit chirp);
  wr("CTRL", 0);
  wait_idle("before a mode change");
  wr("LAUNCH_MODE", chirp ? jd_const("JD_LAUNCH_MODE_CHIRP") : 0);
  chirp_mode = chirp;
  check_eq("launch_regs_o mode after the write", 32'(launch_regs.launch_mode), 32'(chirp));
endtask

// Launch and check the new entry, with the chirp fields and the chirp reinit rule
task automatic launch_chirp_check(string what, bit applied, tb_cfg_t next, tb_chirp_t next_chirp);
  ring_idx_t previous = ring_cur_idx;
  logic reinit;
  launch_now();
  check_eq($sformatf("%s: index one cycle after the launch", what), 32'(ring_cur_idx), 32'(previous));
  @(negedge clk);
  check_eq($sformatf("%s: index two cycles after the launch", what), 32'(ring_cur_idx),
           32'(ring_idx_t'(previous + 1)));
  if (applied) begin
    reinit = differs_reinit(next, current) || (chirp_mode && chirp_differs(next_chirp, current_chirp));
    check_entry(what, ring_cur_idx, next, reinit, differs_hp(next, current), seq_current);
    check_chirp_entry(what, ring_cur_idx, next_chirp);
    current = next;
    current_chirp = next_chirp;
  end else begin
    check_entry(what, ring_cur_idx, current, 1'b0, 1'b0, seq_current);
    check_chirp_entry(what, ring_cur_idx, current_chirp);
  end
endtask

task automatic arm_chirp(string what, tb_cfg_t c, tb_chirp_t k);
  write_cfg(c);
  write_chirp(k);
  arm_and_check(what, c);
  check_chirp_entry(what, ring_cur_idx, k);
  current_chirp = k;
endtask

// Apply a set at a launch and check the reason bits written into the test
task automatic apply_chirp_expect(string what, tb_cfg_t c, tb_chirp_t k, logic [3:0] want);
  check_eq($sformatf("%s: bench verdict", what), 32'(expect_mode_reasons(c, k)), 32'(want));
  write_cfg(c);
  write_chirp(k);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_APPLY"));
  launch_chirp_check(what, want == 0, c, k);
  if (want == 0) begin
    expect_apply_status($sformatf("%s: accepted", what), jd_const("JD_APPLY_STATUS_APPLY_OK"));
  end else begin
    expect_apply_status($sformatf("%s: rejected", what), jd_const("JD_APPLY_STATUS_APPLY_REJECTED")
                        | (32'(want) << jd_const("JD_APPLY_STATUS_APPLY_REASON_SHIFT")));
  end
endtask

// Reset values, version and the static outputs after reset
task automatic chirp_reset_values();
  $display("tb_regs: chirp register reset values and VERSION");
  expect_reg("VERSION", 32'h0001_0001);
  check_eq("VERSION in the header", jd_const("JD_VERSION_VALUE"), 32'h0001_0001);
  expect_reg("CHIRP_F0", 32'h0);
  expect_reg("CHIRP_RATE", 32'h0);
  expect_reg("CHIRP_BINS", 64);
  expect_reg("DAC_AMP", 4096);
  expect_reg("COMP_BINS", 64);
  expect_reg("COMP_SET", 32'h0);
  expect_reg("COMP_SHIFT", 16);
  expect_reg("LAUNCH_MODE", 32'h0);
  expect_reg("DAC_LATENCY", 32'h0);
  expect_reg("H_ADDR", 32'h0);
  expect_reg("H_DATA_I", 32'h0);
  expect_reg("H_DATA_Q", 32'h0);
  expect_reg("IRQ_ENABLE", 32'h0);
  expect_reg("CNT_COMP_SAT", 32'h0);
  check_eq("launch mode after reset", 32'(launch_regs.launch_mode), 32'(LAUNCH_GATE));
  check_eq("DAC latency after reset", 32'(launch_regs.dac_latency), 0);
  check_true("no H write after reset", h_wr.valid === 1'b0);
  wr("IRQ_ENABLE", 32'hFFFF_FFFF);
  expect_reg("IRQ_ENABLE", jd_const("JD_IRQ_ALL"));
  check_eq("IRQ_ENABLE holds bit 27", jd_const("JD_IRQ_ALL"), 32'h0FFF_FFFF);
  wr("IRQ_ENABLE", 0);
endtask

// Shadow chirp fields: captured by ARM and APPLY, frozen while APPLY is pending
task automatic chirp_shadow();
  tb_cfg_t c;
  tb_chirp_t k, next;
  logic [31:0] data;
  bit err;
  $display("tb_regs: chirp shadow registers captured by ARM and APPLY");

  // Keep every writable bit and no other
  foreach (chirp_shadow_regs[i]) begin
    wr(chirp_shadow_regs[i], 32'hFFFF_FFFF);
    expect_reg(chirp_shadow_regs[i], mask_of(chirp_shadow_regs[i]));
    wr(chirp_shadow_regs[i], 32'h0);
    expect_reg(chirp_shadow_regs[i], 32'h0);
  end

  // The reset chirp fields travel with an ARM in gate mode
  c = base_cfg();
  k = reset_chirp();
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_chirp("arm with reset chirp fields", c, k);

  // Every field is captured by APPLY, and none of them reinitializes a gate-mode pulse
  next = base_chirp();
  next.f0 = 32'h8765_4321;
  next.rate = 32'hFEDC_BA98;
  next.chirp_bins = 32'hFFFF_FC00 | 300;
  next.dac_amp = 32'h1FFF;
  next.comp_bins = 511;
  next.comp_set = 1;
  next.comp_shift = 31;
  write_chirp(next);
  wr("CMD", jd_const("JD_CMD_APPLY"));

  // Refuse every chirp shadow register while APPLY is pending
  foreach (chirp_shadow_regs[i]) begin
    logic [31:0] old_value;
    rd(chirp_shadow_regs[i], old_value);
    apb_write(12'(jd_reg(chirp_shadow_regs[i])), ~old_value, err);
    check_true($sformatf("%s with APPLY pending gave no PSLVERR", chirp_shadow_regs[i]), err);
    expect_reg(chirp_shadow_regs[i], old_value);
  end
  launch_chirp_check("chirp fields applied in gate mode", 1'b1, c, next);
  expect_apply_status("chirp fields applied in gate mode", jd_const("JD_APPLY_STATUS_APPLY_OK"));

  // Each field alone, so that a swapped field shows
  foreach (chirp_shadow_regs[i]) begin
    k = current_chirp;
    case (i)
      0: k.f0 = $urandom();
      1: k.rate = $urandom();
      2: k.chirp_bins = $urandom_range(16, 512);
      3: k.dac_amp = $urandom_range(0, 8191);
      4: k.comp_bins = $urandom_range(16, 512);
      5: k.comp_set = 1 - k.comp_set;
      default: k.comp_shift = $urandom_range(10, 31);
    endcase
    wr(chirp_shadow_regs[i], i == 0 ? k.f0 : i == 1 ? k.rate : i == 2 ? k.chirp_bins
       : i == 3 ? k.dac_amp : i == 4 ? k.comp_bins : i == 5 ? k.comp_set : k.comp_shift);
    wr("CMD", jd_const("JD_CMD_APPLY"));
    launch_chirp_check($sformatf("%s alone", chirp_shadow_regs[i]), 1'b1, c, k);
  end

  // A launch without APPLY copies them
  launch_chirp_check("copy of the chirp fields", 1'b0, c, k);
  rd("STATUS", data);
  check_eq("STATUS.ACTIVE_COMP_SET follows the newest entry",
           data & jd_const("JD_STATUS_ACTIVE_COMP_SET"),
           (k.comp_set & 1) != 0 ? jd_const("JD_STATUS_ACTIVE_COMP_SET") : 0);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle("after the chirp shadow checks");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Write LAUNCH_MODE with a chosen setup cycle and report STATUS.IDLE as irq_o shows it there
task automatic mode_write_timed(input int delay, input logic [31:0] value, output bit err,
                                output logic idle_at_setup);
  wait_cycles(delay);
  fork
    apb_write(12'(jd_reg("LAUNCH_MODE")), value, err);
    begin
      @setup_ev;
      idle_at_setup = irq;
    end
  join
endtask

// LAUNCH_MODE only with ENABLE clear and the drain over
task automatic launch_mode_rule();
  int hold = jd_const("JD_IDLE_HOLD_CYCLES");
  logic [31:0] data, refusal;
  logic idle_at_setup;
  bit err;
  $display("tb_regs: LAUNCH_MODE refused unless ENABLE is 0 and STATUS.IDLE is 1");
  rd("WRITE_REFUSAL", refusal);

  // Taken while disabled and idle, and seen at the port in the cycle after the access cycle
  fork
    wr("LAUNCH_MODE", 1);
    begin
      @access_ev;
      check_true("mode unchanged in the access cycle", launch_regs.launch_mode === LAUNCH_GATE);
      @(negedge clk);
      check_true("mode changed after the access cycle", launch_regs.launch_mode === LAUNCH_CHIRP);
    end
  join
  rd("STATUS", data);
  check_eq("STATUS.LAUNCH_MODE in chirp mode", data & jd_const("JD_STATUS_LAUNCH_MODE"),
           jd_const("JD_STATUS_LAUNCH_MODE"));
  wr("LAUNCH_MODE", 32'hFFFF_FFFE);
  expect_reg("LAUNCH_MODE", 0);
  rd("STATUS", data);
  check_eq("STATUS.LAUNCH_MODE in gate mode", data & jd_const("JD_STATUS_LAUNCH_MODE"), 0);

  // Refused while enabled, right behind the CTRL write that sets ENABLE
  apb_write(12'(jd_reg("CTRL")), jd_const("JD_CTRL_ENABLE"), err, 4'hF, 1'b1);
  apb_write(12'(jd_reg("LAUNCH_MODE")), 1, err);
  check_true("LAUNCH_MODE right behind ENABLE gave no PSLVERR", err);
  expect_reg("LAUNCH_MODE", 0);
  check_true("mode kept at the port", launch_regs.launch_mode === LAUNCH_GATE);
  wr_refused("LAUNCH_MODE", 1);
  expect_reg("LAUNCH_MODE", 0);
  expect_reg("WRITE_REFUSAL", refusal);

  // Refused in a drain held open by the compressor, up to the cycle before IDLE rises
  comp_idle = 1'b0;
  apb_write(12'(jd_reg("CTRL")), 0, err, 4'hF, 1'b1);
  apb_write(12'(jd_reg("LAUNCH_MODE")), 1, err);
  check_true("LAUNCH_MODE right behind the ENABLE clear gave no PSLVERR", err);
  wait_cycles(3 * hold);
  wr_refused("LAUNCH_MODE", 1);
  rd("STATUS", data);
  check_eq("not idle while the compressor holds a pulse", data & jd_const("JD_STATUS_IDLE"), 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("IRQ_ENABLE", jd_const("JD_IRQ_IDLE"));
  wr("COEF_ADDR", 32'h0);
  comp_idle = 1'b1;
  mode_write_timed(hold - 2, 1, err, idle_at_setup);
  wait_cycles(1);
  check_true("IDLE still 0 in the setup cycle before it rises", idle_at_setup === 1'b0);
  check_true("LAUNCH_MODE in the last cycle of the drain gave no PSLVERR", err);
  expect_reg("LAUNCH_MODE", 0);

  // Taken in the first setup cycle with IDLE at 1
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  comp_idle = 1'b0;
  wr("CTRL", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("COEF_ADDR", 32'h0);
  comp_idle = 1'b1;
  mode_write_timed(hold - 1, 1, err, idle_at_setup);
  wait_cycles(1);
  check_true("IDLE already 1 in the setup cycle in which it rises", idle_at_setup === 1'b1);
  check_true("LAUNCH_MODE in the cycle IDLE rises refused", !err);
  expect_reg("LAUNCH_MODE", 1);
  expect_reg("WRITE_REFUSAL", refusal);
  wr("LAUNCH_MODE", 0);
  wr("IRQ_ENABLE", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// DAC_LATENCY frozen from ARM until the scheduler is disarmed, with the ARMED refusal bit
task automatic dac_latency_rule();
  logic [31:0] data, old_value, refusal;
  logic armed_at_setup;
  bit err;
  $display("tb_regs: DAC_LATENCY refused while armed or arming");
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  rd("WRITE_REFUSAL", refusal);

  // Taken while disarmed, also under a running loop, and seen at the port
  timing_write("disarmed", "DAC_LATENCY", 1'b0);
  wr("SERVO_CTRL", jd_const("JD_SERVO_CTRL_LOOP_EN"));
  timing_write("disarmed under the loop", "DAC_LATENCY", 1'b0);
  wr("SERVO_CTRL", 0);
  expect_reg("WRITE_REFUSAL", refusal);
  wr("DAC_LATENCY", 32'hFFFF_FFFF);
  expect_reg("DAC_LATENCY", 63);
  check_eq("DAC latency at the port", 32'(launch_regs.dac_latency), 63);

  // Refused right behind ARM, while the scheduler is still arming
  wr("DAC_LATENCY", 17);
  wr("CMD", jd_const("JD_CMD_ARM"));
  apb_write(12'(jd_reg("DAC_LATENCY")), 18, err);
  check_true("DAC_LATENCY right behind ARM gave no PSLVERR", err);
  check_true("scheduler model still arming", sched_status.armed === 1'b0);
  expect_reg("WRITE_REFUSAL", refusal_word("DAC_LATENCY", 1'b1, 1'b0, 1'b0));
  wait_cycles(14);
  check_arm_seq("ARM before the DAC_LATENCY checks");
  expect_reg("DAC_LATENCY", 17);
  check_eq("DAC latency held at the port", 32'(launch_regs.dac_latency), 17);

  // Refused while armed, with the ARMED bit only, also under a running loop
  refusal_write("DAC_LATENCY while armed", "DAC_LATENCY", 19, 1'b1,
                refusal_word("DAC_LATENCY", 1'b1, 1'b0, 1'b0));
  wr("SERVO_CTRL", jd_const("JD_SERVO_CTRL_LOOP_EN"));
  refusal_write("DAC_LATENCY armed under the loop", "DAC_LATENCY", 20, 1'b1,
                refusal_word("DAC_LATENCY", 1'b1, 1'b0, 1'b0));
  wr("SERVO_CTRL", 0);
  expect_reg("DAC_LATENCY", 17);

  // Judged by STATUS.ARMED in its setup cycle right behind a DISARM
  rd("DAC_LATENCY", old_value);
  fork
    begin
      bit e;
      wr("CMD", jd_const("JD_CMD_DISARM"));
      apb_write(12'(jd_reg("DAC_LATENCY")), 21, e);
      err = e;
    end
    begin
      @access_ev;
      @setup_ev;
      armed_at_setup = sched_status.armed;
    end
  join
  check_eq("DAC_LATENCY right behind DISARM", 32'(err), 32'(armed_at_setup));
  expect_reg("DAC_LATENCY", armed_at_setup ? old_value : 21);
  wait_cycles(4);
  timing_write("after DISARM", "DAC_LATENCY", 1'b0);

  // Refused during an ARM that the scheduler refuses, taken once it has answered
  refuse_next_arm = 1'b1;
  wr("CMD", jd_const("JD_CMD_ARM"));
  timing_write("during a refused ARM", "DAC_LATENCY", 1'b1);
  wait_cycles(14);
  check_arm_seq("ARM refused by the scheduler");
  rd("APPLY_STATUS", data);
  check_eq("scheduler refused the ARM", data & 32'h300, jd_const("JD_APPLY_STATUS_ARM_REFUSED"));
  timing_write("after a refused ARM", "DAC_LATENCY", 1'b0);
  wr("DAC_LATENCY", 0);
  wr("CTRL", 0);
  wait_idle("after the DAC_LATENCY checks");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// One H_DATA_Q write, checking the port beat in the cycle after the access cycle
task automatic h_write_check(string what, logic [31:0] addr, logic [31:0] data_i,
                             logic [31:0] data_q, bit refused, input logic [3:0] strb = 4'hF);
  int previous = h_pulses;
  bit err;
  logic beat_in_access, beat_after, beat_later;
  fork
    apb_write(12'(jd_reg("H_DATA_Q")), data_q, err, strb);
    begin
      @access_ev;
      beat_in_access = h_wr.valid;
      @(negedge clk);
      beat_after = h_wr.valid;
      @(negedge clk);
      beat_later = h_wr.valid;
    end
  join
  check_eq($sformatf("%s: PSLVERR", what), 32'(err), 32'(refused));
  check_true($sformatf("%s: no beat in the access cycle", what), beat_in_access === 1'b0);
  check_eq($sformatf("%s: beat after the access cycle", what), 32'(beat_after), 32'(!refused));
  check_true($sformatf("%s: one beat only", what), beat_later === 1'b0);
  check_eq($sformatf("%s: H writes", what), h_pulses, previous + (refused ? 0 : 1));
  if (!refused) begin
    check_eq($sformatf("%s: set", what), 32'(last_h.set), (addr >> 10) & 1);
    check_eq($sformatf("%s: address", what), 32'(last_h.addr), addr & 32'h3FF);
    check_eq($sformatf("%s: I", what), 32'(signed'(last_h.i)),
             32'(signed'(18'(data_i & 32'h3_FFFF))));
    check_eq($sformatf("%s: Q", what), 32'(signed'(last_h.q)),
             32'(signed'(18'(data_q & 32'h3_FFFF))));
  end
endtask

// H coefficient port: staging, address stepping and the APPLY refusal
task automatic h_port();
  logic [31:0] addr, data_i, data_q;
  bit err;
  $display("tb_regs: H_ADDR, H_DATA_I and H_DATA_Q");

  // Writable bits, strobes and read-back
  wr("H_DATA_I", 32'hFFFF_FFFF);
  expect_reg("H_DATA_I", 32'h3_FFFF);
  apb_write(12'(jd_reg("H_DATA_I")), 32'h0000_1234, err, 4'b0001);
  expect_reg("H_DATA_I", 32'h3_FF34);
  wr("H_ADDR", 32'hFFFF_FFFF);
  expect_reg("H_ADDR", 32'h7FF);
  apb_write(12'(jd_reg("H_ADDR")), 32'h0000_0012, err, 4'b0001);
  expect_reg("H_ADDR", 32'h712);
  expect_reg("H_DATA_Q", 0);

  // Store {H_DATA_I, Q}, ignoring bits above 17 and, as for COEF_DATA, the strobes
  wr("H_ADDR", 32'h005);
  wr("H_DATA_I", 32'h2_0001);
  h_write_check("negative I, positive Q", 32'h005, 32'h2_0001, 32'hFFFC_1FFF, 1'b0);
  expect_reg("H_ADDR", 32'h006);
  h_write_check("strobes off", 32'h006, 32'h2_0001, 32'h0002_0000, 1'b0, 4'b0000);
  expect_reg("H_ADDR", 32'h007);
  expect_reg("H_DATA_I", 32'h2_0001);

  // Wrap within set 1
  wr("H_ADDR", 32'h7FF);
  wr("H_DATA_I", 32'h1_FFFF);
  h_write_check("last address of set 1", 32'h7FF, 32'h1_FFFF, 32'h3_FFFF, 1'b0);
  expect_reg("H_ADDR", 32'h400);
  wr("H_ADDR", 32'h3FF);
  h_write_check("last address of set 0", 32'h3FF, 32'h1_FFFF, 32'h0, 1'b0);
  expect_reg("H_ADDR", 32'h000);

  // Refused while APPLY is pending, with H_ADDR kept
  wr("H_ADDR", 32'h4A5);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  h_write_check("with APPLY pending", 32'h4A5, 32'h1_FFFF, 32'h1, 1'b1);
  expect_reg("H_ADDR", 32'h4A5);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_and_check("arm to consume the APPLY", base_cfg());
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle("after the APPLY of the H checks");
  h_write_check("after the APPLY", 32'h4A5, 32'h1_FFFF, 32'h1, 1'b0);

  // A whole set back to back, the I part restaged every 64 coefficients
  $display("tb_regs: 1024 coefficients into set 1");
  wr("H_ADDR", jd_const("JD_H_ADDR_SET"));
  for (int n = 0; n < 1024; n++) begin
    addr = jd_const("JD_H_ADDR_SET") | n;
    if (n % 64 == 0) begin
      data_i = $urandom();
      wr("H_DATA_I", data_i);
    end
    data_q = $urandom();
    h_write_check($sformatf("coefficient %0d", n), addr, data_i, data_q, 1'b0);
  end
  expect_reg("H_ADDR", jd_const("JD_H_ADDR_SET"));
  wr("H_ADDR", 0);
  wr("H_DATA_I", 0);
endtask

// Count the cycles from the access cycle of CMD.ARM to the arm pulse
task automatic arm_cycles(input bit shadow_before, output int n);
  bit err;
  n = -1;
  fork
    begin
      if (shadow_before) apb_write(12'(jd_reg("GAUGE")), current.gauge, err, 4'hF, 1'b1);
      apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
    end
    begin
      @access_ev;
      if (shadow_before) @access_ev;
      n = 0;
      while (sched_cmd.arm !== 1'b1 && n < 20) begin
        @(negedge clk);
        n++;
      end
    end
  join
  wait_cycles(14);
  wr("CMD", jd_const("JD_CMD_DISARM"));
endtask

// The ARM decision keeps its cycle in chirp mode
task automatic chirp_arm_timing();
  int settled, behind;
  $display("tb_regs: ARM decision cycles in both modes");
  for (int mode = 0; mode < 2; mode++) begin
    set_mode(mode != 0);
    current = base_cfg();
    write_cfg(current);
    write_chirp(base_chirp());
    wr("CTRL", jd_const("JD_CTRL_ENABLE"));
    wait_cycles(4);
    arm_cycles(1'b0, settled);
    arm_cycles(1'b1, behind);
    check_eq($sformatf("mode %0d: cycles from a settled ARM to the arm pulse", mode), settled, 2);
    check_eq($sformatf("mode %0d: cycles from an ARM behind a shadow write", mode), behind, 3);
  end

  // A mode change, ENABLE and ARM back to back
  wr("CTRL", 0);
  wait_idle("before the back-to-back mode change");
  begin
    bit err;
    apb_write(12'(jd_reg("LAUNCH_MODE")), 0, err, 4'hF, 1'b1);
    check_true("mode write refused", !err);
    apb_write(12'(jd_reg("CTRL")), jd_const("JD_CTRL_ENABLE"), err, 4'hF, 1'b1);
    check_true("enable refused", !err);
  end
  chirp_mode = 1'b0;
  arm_cycles(1'b0, settled);
  check_eq("cycles from an ARM right behind a mode change", settled, 2);
  wr("CTRL", 0);
  wait_idle("after the ARM timing");
endtask

// APPLY and ARM against each chirp-mode check, at and around every limit
task automatic chirp_check_limits();
  tb_cfg_t c, g;
  tb_chirp_t k, b;
  logic [31:0] data;
  logic [3:0] window = 4'(jd_const("JD_REASON_WINDOW"));
  logic [3:0] range = 4'(jd_const("JD_REASON_RANGE"));
  logic [3:0] period = 4'(jd_const("JD_REASON_PERIOD"));
  logic [3:0] trace = 4'(jd_const("JD_REASON_TRACE"));
  int unsigned lengths[6] = '{0, 15, 16, 512, 513, 1023};
  int unsigned shifts[5] = '{0, 10, 15, 16, 31};
  int unsigned look_aheads[4] = '{16, 64, 511, 512};
  $display("tb_regs: chirp-mode checks at their limits");
  set_mode(1'b1);
  g = base_cfg();
  b = base_chirp();
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_chirp("arm in chirp mode", g, b);
  apply_chirp_expect("base chirp set", g, b, 4'h0);

  // Chirp and compression lengths
  foreach (lengths[i]) begin
    int unsigned length = lengths[i];
    k = b;
    k.chirp_bins = length;
    apply_chirp_expect($sformatf("CHIRP_BINS %0d", length), g, k,
                       length >= 16 && length <= 512 ? 4'h0 : range);
    k = b;
    k.comp_bins = length;
    apply_chirp_expect($sformatf("COMP_BINS %0d", length), g, k,
                       length >= 16 && length <= 512 ? 4'h0 : range);
  end

  // Output shift
  foreach (shifts[i]) begin
    int unsigned shift = shifts[i];
    k = b;
    k.comp_shift = shift;
    apply_chirp_expect($sformatf("COMP_SHIFT %0d", shift), g, k, shift >= 16 ? 4'h0 : range);
  end

  // Start offset at and past the half-band edge, with no sweep
  k = b;
  k.rate = 0;
  k.f0 = 32'h1800_0000;
  apply_chirp_expect("CHIRP_F0 at +0x18000000", g, k, 4'h0);
  k.f0 = 32'h1800_0001;
  apply_chirp_expect("CHIRP_F0 at +0x18000001", g, k, range);
  k.f0 = -32'sh1800_0000;
  apply_chirp_expect("CHIRP_F0 at -0x18000000", g, k, 4'h0);
  k.f0 = -32'sh1800_0001;
  apply_chirp_expect("CHIRP_F0 at -0x18000001", g, k, range);
  k.f0 = 32'h8000_0000;
  apply_chirp_expect("CHIRP_F0 at its most negative", g, k, range);

  // Sweep end exactly on the limit and one step past it, from several starts
  k = b;
  k.f0 = 0;
  k.chirp_bins = 512;
  k.rate = 32'h0300_0000;
  apply_chirp_expect("sweep from 0 up to the edge", g, k, 4'h0);
  k.rate = 32'h0300_0001;
  apply_chirp_expect("sweep from 0 past the upper edge", g, k, range);
  k.rate = -32'sh0300_0000;
  apply_chirp_expect("sweep from 0 down to the edge", g, k, 4'h0);
  k.rate = -32'sh0300_0001;
  apply_chirp_expect("sweep from 0 past the lower edge", g, k, range);
  k.f0 = 32'h1000_0000;
  k.chirp_bins = 128;
  k.rate = 32'h0400_0000;
  apply_chirp_expect("sweep over 128 bins to the edge", g, k, 4'h0);
  k.rate = 32'h0400_0001;
  apply_chirp_expect("sweep over 128 bins past the edge", g, k, range);
  k.f0 = 32'h1800_0000;
  k.chirp_bins = 512;
  k.rate = -32'sh0600_0000;
  apply_chirp_expect("sweep across the whole band", g, k, 4'h0);
  k.rate = -32'sh0600_0001;
  apply_chirp_expect("sweep one step past the whole band", g, k, range);
  k.f0 = 0;
  k.rate = 32'h8000_0000;
  apply_chirp_expect("most negative rate", g, k, range);
  k.rate = 32'h7FFF_FFFF;
  k.chirp_bins = 1023;
  apply_chirp_expect("largest rate and field", g, k, range);

  // Window with look-ahead and hop, on and one sample past the period
  c = g;
  c.period_ns = 30_000;
  c.round_trip = 10_000;
  c.win_length = 4096;
  c.trace_count = 4096;
  foreach (look_aheads[i]) begin
    int unsigned comp = look_aheads[i];
    k = b;
    k.comp_bins = comp;
    c.win_offset = 32_000 - 4 * (4096 + comp + 512) - 4;
    apply_chirp_expect($sformatf("window with COMP_BINS %0d on the period", comp), c, k, 4'h0);
    c.win_offset++;
    apply_chirp_expect($sformatf("window with COMP_BINS %0d one sample over", comp), c, k, window);
  end

  // The gate-mode window that fits, with no room for the look-ahead
  c.win_offset = 32_000 - 4 * 4096 - 4;
  k = b;
  apply_chirp_expect("gate-mode window in chirp mode", c, k, window);
  c.win_length = 4100;
  c.win_offset = 0;
  apply_chirp_expect("window length off the 32-bin grid", c, k, window);

  // Reasons together
  c = g;
  c.period_ns = 9_000;
  c.round_trip = 0;
  c.trace_start = 4096;
  k = b;
  k.comp_shift = 3;
  apply_chirp_expect("period, window, trace and range together", c, k, period | window | trace | range);

  // The reset set fails the chirp window, and passes with a period that fits
  c = reset_cfg();
  k = reset_chirp();
  apply_chirp_expect("reset set in chirp mode", c, k, window);
  c.period_ns = 494_000;
  apply_chirp_expect("reset set with room for the look-ahead", c, k, 4'h0);

  // ARM refused by a chirp check, with the reason bits
  wr("CMD", jd_const("JD_CMD_DISARM"));
  c = g;
  k = b;
  k.comp_bins = 600;
  write_cfg(c);
  write_chirp(k);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  rd("APPLY_STATUS", data);
  check_eq("ARM refused by COMP_BINS", data & 32'hFF00, jd_const("JD_APPLY_STATUS_ARM_REFUSED")
           | (32'(range) << jd_const("JD_APPLY_STATUS_ARM_REASON_SHIFT")));
  rd("IRQ_STATUS", data);
  check_eq("ARM_REFUSED by a chirp check", data, jd_const("JD_IRQ_ARM_REFUSED"));
  c.win_offset = 16 * c.period_ns / 15;
  k = b;
  write_cfg(c);
  write_chirp(k);
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  rd("APPLY_STATUS", data);
  check_eq("ARM refused by the chirp window", data & 32'hFF00, jd_const("JD_APPLY_STATUS_ARM_REFUSED")
           | (32'(window) << jd_const("JD_APPLY_STATUS_ARM_REASON_SHIFT")));

  // Gate mode keeps its own checks and ignores the chirp fields
  set_mode(1'b0);
  c = g;
  k = b;
  k.comp_shift = 0;
  k.chirp_bins = 0;
  k.comp_bins = 1023;
  k.f0 = 32'h7FFF_FFFF;
  k.rate = 32'h7FFF_FFFF;
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_chirp("ARM in gate mode with every chirp field out of range", c, k);
  apply_chirp_expect("gate mode, chirp fields out of range", c, k, 4'h0);
  c.period_ns = 30_000;
  c.round_trip = 10_000;
  c.win_length = 4096;
  c.trace_count = 4096;
  c.win_offset = 32_000 - 4 * 4096 - 4;
  apply_chirp_expect("gate-mode window in gate mode", c, k, 4'h0);
  c.win_offset++;
  apply_chirp_expect("gate-mode window one sample over", c, k, window);
  c = reset_cfg();
  apply_chirp_expect("reset set in gate mode", c, reset_chirp(), 4'h0);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle("after the chirp limits");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Reinitialization on a change of the fields that shape the chirp and its reference
task automatic chirp_reinit();
  tb_cfg_t c;
  tb_chirp_t k;
  $display("tb_regs: reinit on chirp field changes, in both modes");
  for (int mode = 0; mode < 2; mode++) begin
    set_mode(mode != 0);
    c = base_cfg();
    k = base_chirp();
    wr("CTRL", jd_const("JD_CTRL_ENABLE"));
    arm_chirp($sformatf("mode %0d: arm for the reinit checks", mode), c, k);
    launch_chirp_check($sformatf("mode %0d: first launch", mode), 1'b0, c, k);
    foreach (chirp_shadow_regs[i]) begin
      k = current_chirp;
      case (i)
        0: k.f0 = k.f0 + 32'h100;
        1: k.rate = k.rate - 32'h1;
        2: k.chirp_bins = k.chirp_bins + 1;
        3: k.dac_amp = k.dac_amp + 7;
        4: k.comp_bins = k.comp_bins - 1;
        5: k.comp_set = 1 - k.comp_set;
        default: k.comp_shift = k.comp_shift + 1;
      endcase
      apply_chirp_expect($sformatf("mode %0d: %s changed", mode, chirp_shadow_regs[i]), c, k, 4'h0);
      check_eq($sformatf("mode %0d: %s reinit", mode, chirp_shadow_regs[i]),
               32'(ring[ring_cur_idx].reinit), 32'(mode != 0 && i != 3 && i != 6));
    end

    // The same values again reinitialize nothing
    apply_chirp_expect($sformatf("mode %0d: chirp fields unchanged", mode), c, k, 4'h0);
    check_eq($sformatf("mode %0d: reinit without a change", mode), 32'(ring[ring_cur_idx].reinit), 0);
    wr("CMD", jd_const("JD_CMD_DISARM"));
  end
  wr("CTRL", 0);
  wait_idle("after the reinit checks");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Draw chirp fields near the limits of every chirp check
function automatic void random_chirp_set(inout tb_cfg_t c, inout tb_chirp_t k);
  int unsigned pick = $urandom_range(0, 9);
  longint limit = 64 * longint'(jd_const("JD_MAX_SWEEP_OFFSET"));
  k.chirp_bins = $urandom_range(16, 512);
  k.comp_bins = $urandom_range(16, 512);
  k.comp_shift = $urandom_range(16, 31);
  k.comp_set = $urandom_range(0, 1);
  k.dac_amp = $urandom_range(0, 8191);
  k.f0 = 32'($urandom_range(0, 32'h3000_0000)) - 32'h1800_0000;
  k.rate = 32'($signed($urandom_range(0, 32'h0020_0000)) - 32'sh0010_0000);
  c.win_length = 32 * $urandom_range(1, 64);
  c.trace_stride = 1;
  c.trace_count = c.win_length;
  c.trace_start = 0;
  c.period_ns = $urandom_range(14_000, 40_000);
  c.round_trip = 10_000;
  c.win_offset = $urandom_range(0, 400);
  case (pick)
    0: k.chirp_bins = $urandom_range(0, 1) ? $urandom_range(0, 17) : $urandom_range(510, 1023);
    1: k.comp_bins = $urandom_range(0, 1) ? $urandom_range(0, 17) : $urandom_range(510, 1023);
    2: k.comp_shift = $urandom_range(0, 17);
    3: k.f0 = ($urandom_range(0, 1) ? 32'h1800_0000 : -32'sh1800_0000) + $urandom_range(0, 2) - 1;
    4, 5: begin
      // Put the sweep end on the limit, or one rate step past it
      longint target = $urandom_range(0, 1) ? limit : -limit;
      longint f0 = longint'(int'(k.f0));
      longint rate;
      k.chirp_bins = $urandom_range(32, 512);
      rate = (target - 64 * f0) / longint'(k.chirp_bins);
      rate = rate + ($urandom_range(0, 2) - 1);
      k.rate = 32'(rate);
    end
    6, 7: begin
      // Put the window with look-ahead and hop on the period, or one sample past it
      longint room = 16 * longint'(c.period_ns) / 15 - 4 * (longint'(c.win_length)
          + longint'(k.comp_bins) + 512) - 4;
      if (room < 0) c.period_ns = c.period_ns + 20_000;
      room = 16 * longint'(c.period_ns) / 15 - 4 * (longint'(c.win_length)
          + longint'(k.comp_bins) + 512) - 4;
      c.win_offset = 32'(room) + $urandom_range(0, 1);
    end
    8: k.rate = $urandom();
    default: ;
  endcase
endfunction

task automatic chirp_random();
  tb_cfg_t c;
  tb_chirp_t k;
  logic [3:0] reasons;
  logic [31:0] data;
  int accepted = 0, rejected = 0;
  $display("tb_regs: random chirp sets against the bench's reading of the checks");
  set_mode(1'b1);
  c = base_cfg();
  k = base_chirp();
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_chirp("arm for the random chirp sets", c, k);
  for (int n = 0; n < 160; n++) begin
    c = current;
    k = current_chirp;
    random_chirp_set(c, k);
    reasons = expect_chirp_reasons(c, k);
    write_cfg(c);
    write_chirp(k);
    wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
    wr("CMD", jd_const("JD_CMD_APPLY"));
    wait_cycles($urandom_range(0, 3));
    launch_chirp_check($sformatf("random chirp set %0d", n), reasons == 0, c, k);
    rd("APPLY_STATUS", data);
    if (reasons == 0) begin
      accepted++;
      check_eq($sformatf("random chirp set %0d accepted", n), data & 32'hFF,
               jd_const("JD_APPLY_STATUS_APPLY_OK"));
    end else begin
      rejected++;
      check_eq($sformatf("random chirp set %0d rejected", n), data & 32'hFF,
               jd_const("JD_APPLY_STATUS_APPLY_REJECTED")
               | (32'(reasons) << jd_const("JD_APPLY_STATUS_APPLY_REASON_SHIFT")));
    end
  end
  $display("tb_regs: %0d random chirp sets accepted, %0d rejected", accepted, rejected);
  check_true("random chirp sets exercised both outcomes", accepted > 20 && rejected > 20);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle("after the random chirp sets");
endtask

// One H_DATA_Q write into a set, refused or taken, with H_ADDR checked afterwards
task automatic h_write_expect(string what, int set, bit refused);
  logic [31:0] base = (set != 0 ? jd_const("JD_H_ADDR_SET") : 0) | 32'h1A5;
  wr("H_ADDR", base);
  h_write_check(what, base, 32'h0, $urandom(), refused);
  expect_reg("H_ADDR", base + (refused ? 0 : 1));
endtask

task automatic expect_comp_status(string what, int active, logic [1:0] busy);
  logic [31:0] data;
  rd("STATUS", data);
  check_eq($sformatf("%s: ACTIVE_COMP_SET", what), data & jd_const("JD_STATUS_ACTIVE_COMP_SET"),
           active != 0 ? jd_const("JD_STATUS_ACTIVE_COMP_SET") : 0);
  check_eq($sformatf("%s: COMP_BUSY", what), data & jd_const("JD_STATUS_COMP_BUSY_MASK"),
           32'(busy) << jd_const("JD_STATUS_COMP_BUSY_SHIFT"));
endtask

// Write H_DATA_Q with a chosen setup cycle and report STATUS.IDLE as irq_o shows it there
task automatic h_write_timed(input int delay, output bit err, output logic idle_at_setup);
  wait_cycles(delay);
  fork
    apb_write(12'(jd_reg("H_DATA_Q")), 32'h0BAD, err);
    begin
      @setup_ev;
      idle_at_setup = irq;
    end
  join
endtask

// Set rule of the H coefficients across a COMP_SET change, with pulses in flight
task automatic comp_sets(bit chirp);
  tb_cfg_t c;
  tb_chirp_t k;
  int hold = jd_const("JD_IDLE_HOLD_CYCLES");
  string m = chirp ? "chirp" : "gate";
  int previous;
  bit err;
  logic idle_at_setup;
  $display("tb_regs: H set rule in %s mode", m);
  apply_reset(5);
  wait_cycles(4);
  seq_current = 0;
  chirp_mode = 1'b0;
  comp_busy = '0;
  if (chirp) set_mode(1'b1);

  // Disabled and idle: every set is free, whatever the compressor reports
  expect_comp_status($sformatf("%s: idle after reset", m), 0, 2'b00);
  comp_busy = 2'b11;
  expect_comp_status($sformatf("%s: idle with the compressor busy", m), 0, 2'b00);
  h_write_expect($sformatf("%s: set 0 while idle", m), 0, 1'b0);
  h_write_expect($sformatf("%s: set 1 while idle", m), 1, 1'b0);
  comp_busy = 2'b00;

  // Arm on set 0: only the next pulse's set is busy
  c = base_cfg();
  k = base_chirp();
  k.comp_set = 0;
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_chirp($sformatf("%s: arm on set 0", m), c, k);
  expect_comp_status($sformatf("%s: armed on set 0", m), 0, 2'b01);
  h_write_expect($sformatf("%s: set 0 of the next pulse", m), 0, 1'b1);
  h_write_expect($sformatf("%s: set 1 free", m), 1, 1'b0);

  // Launch n - 1 on set 0, then APPLY set 1, which refuses every set while pending
  launch_chirp_check($sformatf("%s: launch on set 0", m), 1'b0, c, k);
  expect_comp_status($sformatf("%s: launched on set 0", m), 0, 2'b01);
  k.comp_set = 1;
  write_chirp(k);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  expect_comp_status($sformatf("%s: APPLY pending", m), 0, 2'b01);
  h_write_expect($sformatf("%s: set 1 with APPLY pending", m), 1, 1'b1);

  // Launch n switches the next pulse to set 1, and pulse n still reads set 0
  launch_chirp_check($sformatf("%s: switch to set 1", m), 1'b1, c, k);
  expect_comp_status($sformatf("%s: switched to set 1", m), 1, 2'b11);
  h_write_expect($sformatf("%s: set 0 of the launched pulse", m), 0, 1'b1);
  h_write_expect($sformatf("%s: set 1 of the next pulse", m), 1, 1'b1);
  comp_busy = 2'b01;

  // Launch n + 1 on set 1, with pulse n still in the compressor
  launch_chirp_check($sformatf("%s: launch n + 1", m), 1'b0, c, k);
  expect_comp_status($sformatf("%s: pulse n in flight after launch n + 1", m), 1, 2'b11);
  h_write_expect($sformatf("%s: set 0 of the pulse in flight", m), 0, 1'b1);
  comp_busy = 2'b11;
  h_write_expect($sformatf("%s: set 0 with both in flight", m), 0, 1'b1);

  // Pulse n makes its last H read in the access cycle of a write: still refused
  wr("H_ADDR", 32'h1A5);
  previous = h_pulses;
  fork
    apb_write(12'(jd_reg("H_DATA_Q")), 32'h1357, err);
    begin
      @access_ev;
      comp_busy[0] = 1'b0;
    end
  join
  wait_cycles(2);
  check_true($sformatf("%s: set 0 busy only in the setup cycle gave no PSLVERR", m), err);
  check_eq($sformatf("%s: set 0 busy only in the setup cycle: H writes", m), h_pulses, previous);
  expect_comp_status($sformatf("%s: pulse n has left set 0", m), 1, 2'b10);
  h_write_expect($sformatf("%s: set 0 after its last read", m), 0, 1'b0);

  // Set 0 turning busy in the access cycle does not refuse a write decided in its setup cycle
  wr("H_ADDR", 32'h1A5);
  previous = h_pulses;
  fork
    apb_write(12'(jd_reg("H_DATA_Q")), 32'h2468, err);
    begin
      @access_ev;
      comp_busy[0] = 1'b1;
    end
  join
  wait_cycles(2);
  check_true($sformatf("%s: set 0 busy from the access cycle refused", m), !err);
  check_eq($sformatf("%s: set 0 busy from the access cycle: H writes", m), h_pulses, previous + 1);
  comp_busy = 2'b00;

  // Switch back to set 0 at launch n + 2, then free set 1 at launch n + 3
  k.comp_set = 0;
  write_chirp(k);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  launch_chirp_check($sformatf("%s: switch back to set 0", m), 1'b1, c, k);
  expect_comp_status($sformatf("%s: switched back to set 0", m), 0, 2'b11);
  h_write_expect($sformatf("%s: set 1 of the launched pulse", m), 1, 1'b1);
  wr("H_ADDR", jd_const("JD_H_ADDR_SET") | 32'h1A5);
  previous = h_pulses;
  fork
    apb_write(12'(jd_reg("H_DATA_Q")), 32'h1357, err);
    begin
      @setup_ev;
      launch_now();
    end
  join
  wait_cycles(2);
  check_true($sformatf("%s: set 1 write in the launch cycle gave no PSLVERR", m), err);
  check_eq($sformatf("%s: set 1 write in the launch cycle: H writes", m), h_pulses, previous);
  check_entry($sformatf("%s: copy at launch n + 3", m), ring_cur_idx, c, 1'b0, 1'b0, seq_current);
  expect_comp_status($sformatf("%s: launched on set 0", m), 0, 2'b01);
  h_write_expect($sformatf("%s: set 1 after the launch on set 0", m), 1, 1'b0);

  // Drain: a pulse in flight on set 1 and the launched set stay busy until IDLE
  comp_busy = 2'b10;
  comp_idle = 1'b0;
  wr("CTRL", 0);
  expect_comp_status($sformatf("%s: drain started", m), 0, 2'b11);
  h_write_expect($sformatf("%s: set 0 right after ENABLE clear", m), 0, 1'b1);
  h_write_expect($sformatf("%s: set 1 in flight after ENABLE clear", m), 1, 1'b1);
  wait_cycles(2 * hold);
  comp_busy = 2'b00;
  expect_comp_status($sformatf("%s: compressor done, drain not over", m), 0, 2'b01);
  h_write_expect($sformatf("%s: set 1 after the pulse left", m), 1, 1'b0);
  h_write_expect($sformatf("%s: set 0 in the drain", m), 0, 1'b1);

  // Last setup cycle before IDLE rises refused, the first with IDLE at 1 taken
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("IRQ_ENABLE", jd_const("JD_IRQ_IDLE"));
  wr("H_ADDR", 32'h1A5);
  previous = h_pulses;
  comp_idle = 1'b1;
  h_write_timed(hold - 2, err, idle_at_setup);
  wait_cycles(1);
  check_true($sformatf("%s: IDLE still 0 in the setup cycle before it rises", m),
             idle_at_setup === 1'b0);
  check_true($sformatf("%s: set 0 in the last cycle of the drain gave no PSLVERR", m), err);
  check_eq($sformatf("%s: set 0 in the last cycle of the drain: H writes", m), h_pulses, previous);
  wait_idle("after the first H drain");
  expect_comp_status($sformatf("%s: drained", m), 0, 2'b00);
  h_write_expect($sformatf("%s: set 0 after the drain", m), 0, 1'b0);

  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  comp_idle = 1'b0;
  wr("CTRL", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("H_ADDR", 32'h1A5);
  previous = h_pulses;
  comp_idle = 1'b1;
  h_write_timed(hold - 1, err, idle_at_setup);
  wait_cycles(1);
  check_true($sformatf("%s: IDLE already 1 in the setup cycle in which it rises", m),
             idle_at_setup === 1'b1);
  check_true($sformatf("%s: set 0 in the cycle IDLE rises refused", m), !err);
  check_eq($sformatf("%s: set 0 in the cycle IDLE rises: H writes", m), h_pulses, previous + 1);
  wr("IRQ_ENABLE", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));

  // After a new ARM the previous run's last pulse keeps its set busy until the first launch
  k.comp_set = 1;
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  arm_chirp($sformatf("%s: re-arm on set 1", m), c, k);
  expect_comp_status($sformatf("%s: re-armed on set 1", m), 1, 2'b11);
  h_write_expect($sformatf("%s: set 0 of the previous run's last pulse", m), 0, 1'b1);
  launch_chirp_check($sformatf("%s: first launch of the new run", m), 1'b0, c, k);
  expect_comp_status($sformatf("%s: first launch on set 1", m), 1, 2'b10);
  h_write_expect($sformatf("%s: set 0 after the first launch", m), 0, 1'b0);
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle($sformatf("%s: after the re-arm", m));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// STATUS.IDLE waits for the compressor through the whole hold
task automatic comp_idle_hold();
  logic [31:0] data;
  int hold = jd_const("JD_IDLE_HOLD_CYCLES");
  int waited;
  $display("tb_regs: IDLE hold from the compressor's idle");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("IRQ_ENABLE", jd_const("JD_IRQ_IDLE"));

  // The compressor drains last
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  comp_idle = 1'b0;
  wr("CTRL", 0);
  wait_cycles(2000);
  rd("STATUS", data);
  check_eq("not idle while the compressor drains", data & jd_const("JD_STATUS_IDLE"), 0);
  comp_idle = 1'b1;
  cycles_to_irq(waited);
  check_eq("cycles from the compressor's idle to IDLE", waited, hold);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));

  // The compressor busy in the last cycle of the hold restarts it
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("CTRL", 0);
  wait_cycles(hold - 1);
  check_true("irq_o low before the hold ends", irq === 1'b0);
  comp_idle = 1'b0;
  wait_cycles(1);
  comp_idle = 1'b1;
  cycles_to_irq(waited);
  check_eq("cycles from a compressor restart to IDLE", waited, hold);
  rd("IRQ_STATUS", data);
  check_eq("one IDLE after the restart", data, jd_const("JD_IRQ_IDLE"));

  // A compressor busy outside a drain raises nothing
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  comp_idle = 1'b0;
  wait_cycles(5);
  comp_idle = 1'b1;
  rd("IRQ_STATUS", data);
  check_eq("no IDLE without a drain", data, 0);
  rd("STATUS", data);
  check_eq("idle held outside a drain", data & jd_const("JD_STATUS_IDLE"), jd_const("JD_STATUS_IDLE"));
  wr("IRQ_ENABLE", 0);
endtask

// Pulse the compressor or capture events and read back both counters and the interrupt bits
task automatic comp_event_check(string what, int cap_ovr, int comp_ovr, int comp_sat,
                                int want_ovr, int want_sat);
  logic [31:0] data;
  logic [31:0] irq_want;
  wr("CNT_OVERRANGE", 0);
  wr("CNT_COMP_SAT", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  for (int n = 0; n < cap_ovr || n < comp_ovr || n < comp_sat; n++) begin
    cap_events.ovr_bin = n < cap_ovr;
    comp_events.ovr_bin = n < comp_ovr;
    comp_events.sat_bin = n < comp_sat;
    @(negedge clk);
  end
  cap_events.ovr_bin = 1'b0;
  comp_events = '0;
  wait_cycles(1);
  expect_reg("CNT_OVERRANGE", want_ovr);
  expect_reg("CNT_COMP_SAT", want_sat);
  irq_want = (want_ovr != 0 ? jd_const("JD_IRQ_OVERRANGE") : 0)
      | (want_sat != 0 ? jd_const("JD_IRQ_COMP_SAT") : 0);
  rd("IRQ_STATUS", data);
  check_eq($sformatf("%s: IRQ_STATUS", what), data, irq_want);
endtask

// Overrange from the capture in gate mode and from the compressor in chirp mode, and COMP_SAT
task automatic comp_counters();
  logic [31:0] data;
  $display("tb_regs: CNT_COMP_SAT, IRQ COMP_SAT and the overrange source of each mode");
  comp_event_check("gate mode, capture overrange", 7, 0, 0, 7, 0);
  comp_event_check("gate mode, compressor overrange ignored", 0, 9, 0, 0, 0);
  comp_event_check("gate mode, both overrange sources", 5, 3, 0, 5, 0);
  comp_event_check("gate mode, compressor clamps", 0, 0, 4, 0, 4);
  set_mode(1'b1);
  comp_event_check("chirp mode, capture overrange ignored", 7, 0, 0, 0, 0);
  comp_event_check("chirp mode, compressor overrange", 0, 9, 0, 9, 0);
  comp_event_check("chirp mode, both overrange sources", 5, 3, 0, 3, 0);
  comp_event_check("chirp mode, clamps with overrange", 0, 6, 6, 6, 6);
  comp_event_check("chirp mode, clamps alone", 0, 0, 11, 0, 11);

  // irq_o through the enable of bit 27
  wr("IRQ_ENABLE", jd_const("JD_IRQ_COMP_SAT"));
  expect_reg("IRQ_ENABLE", jd_const("JD_IRQ_COMP_SAT"));
  wait_cycles(2);
  check_true("irq_o follows a pending COMP_SAT", irq === 1'b1);
  wr("IRQ_STATUS", jd_const("JD_IRQ_COMP_SAT"));
  wait_cycles(2);
  check_true("irq_o low once COMP_SAT is cleared", irq === 1'b0);

  // A W1C of COMP_SAT against a new clamp leaves it set, and a clear against one leaves 1
  fork
    wr("IRQ_STATUS", jd_const("JD_IRQ_COMP_SAT"));
    begin
      @access_ev;
      comp_events.sat_bin = 1'b1;
      @(negedge clk);
      comp_events.sat_bin = 1'b0;
    end
  join
  rd("IRQ_STATUS", data);
  check_eq("W1C against a new clamp", data & jd_const("JD_IRQ_COMP_SAT"), jd_const("JD_IRQ_COMP_SAT"));
  fork
    wr("CNT_COMP_SAT", 0);
    begin
      @access_ev;
      comp_events.sat_bin = 1'b1;
      @(negedge clk);
      comp_events.sat_bin = 1'b0;
    end
  join
  expect_reg("CNT_COMP_SAT", 1);

  // Saturate from a preset count
  force u_unit.u_counters.count_q[22] = 32'hFFFF_FFFE;
  @(negedge clk);
  release u_unit.u_counters.count_q[22];
  for (int n = 0; n < 5; n++) begin
    comp_events.sat_bin = 1'b1;
    @(negedge clk);
  end
  comp_events.sat_bin = 1'b0;
  expect_reg("CNT_COMP_SAT", jd_const("JD_CNT_MAX"));
  wr("CNT_COMP_SAT", 0);
  wr("IRQ_ENABLE", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  set_mode(1'b0);
endtask

task automatic run_chirp(string test);
  apply_reset(5);
  wait_cycles(4);
  seq_current = 0;
  chirp_mode = 1'b0;
  case (test)
    "chirp_regs": begin
      chirp_reset_values();
      chirp_shadow();
      launch_mode_rule();
      dac_latency_rule();
      h_port();
    end
    "chirp_checks": begin
      chirp_arm_timing();
      chirp_check_limits();
      chirp_reinit();
      chirp_random();
    end
    "comp_sets": begin
      comp_sets(1'b0);
      comp_sets(1'b1);
      comp_idle_hold();
    end
    "comp_counters": comp_counters();
    default: fail($sformatf("no test named %s", test));
  endcase
endtask

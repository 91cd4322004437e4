// Register test through the top-level ports

// Check that every mapped register reads its reset value
task automatic top_reset_values();
  int unsigned offset, mask, reset;
  int access;
  logic [31:0] data;
  bit err;
  int live = 0;
  logic [31:0] status_own = jd_const("JD_STATUS_IDLE") | jd_const("JD_STATUS_ENABLE")
      | jd_const("JD_STATUS_APPLY_PENDING") | jd_const("JD_STATUS_ACTIVE_MF_SET");
  $display("tb_regs: reset values of %0d registers", jd_reg_count());
  for (int i = 0; i < jd_reg_count(); i++) begin
    jd_reg_info(i, offset, mask, reset, access);
    apb_read(12'(offset), data, err);
    check_true($sformatf("read %s answered with PSLVERR", jd_reg_name(i)), !err);
    case (access)
      AccW1s, AccW: check_eq($sformatf("%s reads 0", jd_reg_name(i)), data, '0);
      AccLive: live++;
      AccRo: begin
        // Only the control bits of STATUS have a fixed value after reset
        if (jd_reg_name(i) == "STATUS") begin
          $display("tb_regs: STATUS after reset 0x%08h", data);
          check_eq("STATUS control bits after reset", data & status_own, reset & status_own);
        end else begin
          check_eq($sformatf("%s reset value", jd_reg_name(i)), data, reset);
        end
      end
      default: check_eq($sformatf("%s reset value", jd_reg_name(i)), data, reset);
    endcase
  end
  $display("tb_regs: %0d time registers follow the time base and have no fixed reset value", live);
endtask

// Check PSLVERR on every unmapped or misaligned address
task automatic top_unmapped();
  bit mapped[int unsigned];
  int unsigned offset, mask, reset;
  int access;
  logic [31:0] data;
  bit err;
  int count = 0;
  for (int i = 0; i < jd_reg_count(); i++) begin
    jd_reg_info(i, offset, mask, reset, access);
    mapped[offset] = 1'b1;
  end
  $display("tb_regs: sweeping the address space for PSLVERR");
  for (int unsigned addr = 0; addr < 4096; addr += 4) begin
    if (!mapped.exists(addr)) begin
      apb_read(12'(addr), data, err);
      check_true($sformatf("read of unmapped 0x%03h gave no PSLVERR", addr), err);
      check_eq($sformatf("read data of unmapped 0x%03h", addr), data, '0);
      apb_write(12'(addr), 32'hFFFF_FFFF, err);
      check_true($sformatf("write to unmapped 0x%03h gave no PSLVERR", addr), err);
      count++;
    end else begin
      for (int unsigned low = 1; low < 4; low++) begin
        apb_read(12'(addr + low), data, err);
        check_true($sformatf("misaligned read 0x%03h gave no PSLVERR", addr + low), err);
        apb_write(12'(addr + low), 32'hFFFF_FFFF, err);
        check_true($sformatf("misaligned write 0x%03h gave no PSLVERR", addr + low), err);
      end
    end
  end
  $display("tb_regs: %0d unmapped words refused", count);
endtask

// Check the writable bits and byte strobes of every read-write register
// Wait until the time base is free again before an addend write, because a write to ADDEND
// starts a resynchronization and an ADDEND write while STATUS.STEP_BUSY is 1 is refused
task automatic rate_write(input string name, input logic [11:0] offset, input logic [31:0] data,
                          output bit err, input logic [3:0] strb = 4'hF);
  logic [31:0] status;
  bit read_err;
  if (name == "ADDEND_NS" || name == "ADDEND_FRAC") begin
    wait_cycles(8);
    for (int n = 0; n < 100; n++) begin
      apb_read(12'(jd_reg("STATUS")), status, read_err);
      if ((status & jd_const("JD_STATUS_STEP_BUSY")) == 0) break;
      if (n == 99) fail("STATUS.STEP_BUSY did not fall before an addend write");
    end
  end
  apb_write(offset, data, err, strb);
endtask

task automatic top_read_write();
  int unsigned offset, mask, reset;
  int access;
  logic [31:0] data, first, second, strobe_bits;
  logic [3:0] strobe;
  bit err;
  $display("tb_regs: write masks and byte strobes");
  for (int i = 0; i < jd_reg_count(); i++) begin
    jd_reg_info(i, offset, mask, reset, access);
    if (access != AccRw) continue;

    rate_write(jd_reg_name(i), 12'(offset), 32'hFFFF_FFFF, err);
    check_true($sformatf("write %s refused", jd_reg_name(i)), !err);
    apb_read(12'(offset), data, err);
    check_eq($sformatf("%s after all ones", jd_reg_name(i)), data, mask);

    rate_write(jd_reg_name(i), 12'(offset), 32'h0, err);
    apb_read(12'(offset), data, err);
    check_eq($sformatf("%s after zero", jd_reg_name(i)), data, '0);

    for (int k = 0; k < 4; k++) begin
      first = $urandom();
      second = $urandom();
      strobe = 4'($urandom());
      strobe_bits = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      rate_write(jd_reg_name(i), 12'(offset), first, err);
      rate_write(jd_reg_name(i), 12'(offset), second, err, strobe);
      apb_read(12'(offset), data, err);
      check_eq($sformatf("%s with PSTRB %b", jd_reg_name(i), strobe), data,
               ((first & ~strobe_bits) | (second & strobe_bits)) & mask);
    end

    rate_write(jd_reg_name(i), 12'(offset), reset, err);
    apb_read(12'(offset), data, err);
    check_eq($sformatf("%s restored", jd_reg_name(i)), data, reset);
  end
endtask

// Check that read-only registers refuse writes and counters clear
task automatic top_read_only();
  int unsigned offset, mask, reset;
  int access;
  logic [31:0] previous, after;
  bit err;
  $display("tb_regs: read-only, command and counter registers");
  for (int i = 0; i < jd_reg_count(); i++) begin
    jd_reg_info(i, offset, mask, reset, access);
    case (access)
      AccRo: begin
        apb_read(12'(offset), previous, err);
        apb_write(12'(offset), ~previous, err);
        check_true($sformatf("write to RO %s gave no PSLVERR", jd_reg_name(i)), err);
        apb_read(12'(offset), after, err);
        if (jd_reg_name(i) != "STATUS") begin
          check_eq($sformatf("%s after a refused write", jd_reg_name(i)), after, previous);
        end
      end
      AccLive: begin
        apb_write(12'(offset), 32'hFFFF_FFFF, err);
        check_true($sformatf("write to RO %s gave no PSLVERR", jd_reg_name(i)), err);
      end
      AccClr: begin
        apb_write(12'(offset), 32'h1234_5678, err);
        check_true($sformatf("clear of %s refused", jd_reg_name(i)), !err);
        apb_read(12'(offset), after, err);
        check_eq($sformatf("%s after clear", jd_reg_name(i)), after, '0);
      end
      AccW1s: begin
        apb_write(12'(offset), 32'h0, err);
        check_true("empty command refused", !err);
        apb_read(12'(offset), after, err);
        check_eq("CMD reads 0", after, '0);
      end
      default: ;
    endcase
  end
endtask

// Check the interrupt status bits, their clearing and the level output
task automatic top_interrupts();
  logic [31:0] data;
  bit err;
  int unsigned refused = jd_const("JD_IRQ_ARM_REFUSED");
  int unsigned idle = jd_const("JD_IRQ_IDLE");
  $display("tb_regs: interrupt status, clearing and irq_o");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));

  // Raise ARM_REFUSED by arming while disabled
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true("ARM while disabled gave no PSLVERR", err);
  rd("IRQ_STATUS", data);
  check_eq("ARM_REFUSED raised", data & refused, refused);
  rd("APPLY_STATUS", data);
  check_eq("APPLY_STATUS after a refused ARM", data, jd_const("JD_APPLY_STATUS_ARM_REFUSED"));

  // Raise IDLE by enabling and disabling
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  rd("STATUS", data);
  check_eq("STATUS.ENABLE", data & (jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_IDLE")),
           jd_const("JD_STATUS_ENABLE"));
  wr("CTRL", 0);
  wait_cycles(jd_const("JD_IDLE_HOLD_CYCLES") - 20);
  rd("STATUS", data);
  check_eq("STATUS.IDLE within the hold", data & jd_const("JD_STATUS_IDLE"), 0);
  rd("IRQ_STATUS", data);
  check_eq("no IDLE within the hold", data & idle, 0);
  wait_cycles(20);
  rd("STATUS", data);
  check_eq("STATUS.IDLE after disable", data & jd_const("JD_STATUS_IDLE"),
           jd_const("JD_STATUS_IDLE"));
  rd("IRQ_STATUS", data);
  check_eq("IDLE raised", data & (idle | refused), idle | refused);

  // Clear with zeros, with the lane strobe off, then for real
  wr("IRQ_STATUS", 0);
  rd("IRQ_STATUS", data);
  check_eq("W1C of zero", data & (idle | refused), idle | refused);
  apb_write(12'(jd_reg("IRQ_STATUS")), refused | idle, err, 4'b1010);
  rd("IRQ_STATUS", data);
  check_eq("W1C with lanes 0 and 2 off", data & (idle | refused), idle | refused);
  apb_write(12'(jd_reg("IRQ_STATUS")), refused | idle, err, 4'b0001);
  rd("IRQ_STATUS", data);
  check_eq("W1C of lane 0 only", data & (idle | refused), idle);
  wr("IRQ_STATUS", idle);
  rd("IRQ_STATUS", data);
  check_eq("W1C of IDLE", data & (idle | refused), 0);

  // Drive irq_o through the enable
  wr("IRQ_ENABLE", refused);
  wait_cycles(2);
  check_true("irq_o low with nothing pending", irq === 1'b0);
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  wait_cycles(2);
  check_true("irq_o high on an enabled source", irq === 1'b1);
  wr("IRQ_ENABLE", 0);
  wait_cycles(2);
  check_true("irq_o low once disabled", irq === 1'b0);
  wr("IRQ_ENABLE", refused);
  wr("IRQ_STATUS", refused);
  wait_cycles(2);
  check_true("irq_o low once cleared", irq === 1'b0);
  wr("IRQ_ENABLE", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Check APPLY pending, shadow refusal, arming and the coefficient port
task automatic top_apply_and_coef();
  logic [31:0] data;
  bit err;
  $display("tb_regs: APPLY pending, shadow refusal, ARM and coefficient writes");

  // Walk the coefficient address
  wr("COEF_ADDR", jd_const("JD_COEF_ADDR_SET") | (3 << jd_const("JD_COEF_ADDR_PHASE_SHIFT")) | 30);
  repeat (3) wr("COEF_DATA", 16'h1234);
  expect_reg("COEF_ADDR", jd_const("JD_COEF_ADDR_SET") | (4 << jd_const("JD_COEF_ADDR_PHASE_SHIFT")) | 1);
  wr("COEF_ADDR", 32'h3FF);
  wr("COEF_DATA", 16'h0001);
  expect_reg("COEF_ADDR", jd_const("JD_COEF_ADDR_SET"));

  // Refuse coefficient writes into the active set while enabled
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  rd("STATUS", data);
  check_eq("active set after reset", data & jd_const("JD_STATUS_ACTIVE_MF_SET"), 0);
  wr("COEF_ADDR", 32'h005);
  wr_refused("COEF_DATA", 16'h4321);
  expect_reg("COEF_ADDR", 32'h005);
  wr("COEF_ADDR", jd_const("JD_COEF_ADDR_SET") | 32'h005);
  wr("COEF_DATA", 16'h4321);
  expect_reg("COEF_ADDR", jd_const("JD_COEF_ADDR_SET") | 32'h006);

  // Hold the shadow set while APPLY is pending
  wr("CMD", jd_const("JD_CMD_APPLY"));
  rd("STATUS", data);
  check_eq("APPLY_PENDING", data & jd_const("JD_STATUS_APPLY_PENDING"),
           jd_const("JD_STATUS_APPLY_PENDING"));
  wr_refused("PERIOD_NS", 20000);
  expect_reg("PERIOD_NS", reset_of("PERIOD_NS"));
  wr_refused("GATE_BINS", 100);
  expect_reg("GATE_BINS", reset_of("GATE_BINS"));
  wr_refused("COEF_DATA", 16'h1111);

  // Place T0 half a millisecond ahead, inside the scheduler's range
  wr("T0_NS", 500_000);

  // Arm, which consumes the pending APPLY
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(8);
  rd("STATUS", data);
  check_eq("APPLY_PENDING after ARM", data & jd_const("JD_STATUS_APPLY_PENDING"), 0);
  rd("APPLY_STATUS", data);
  check_eq("APPLY_STATUS after ARM", data,
           jd_const("JD_APPLY_STATUS_APPLY_OK") | jd_const("JD_APPLY_STATUS_ARM_OK"));
  rd("IRQ_STATUS", data);
  check_eq("APPLIED raised by ARM", data & jd_const("JD_IRQ_APPLIED"), jd_const("JD_IRQ_APPLIED"));
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);

  // Refuse an ARM whose set fails the period check
  wr("PERIOD_NS", 5000);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(8);
  rd("APPLY_STATUS", data);
  check_eq("APPLY_STATUS after a failed ARM", data,
           jd_const("JD_APPLY_STATUS_APPLY_OK") | jd_const("JD_APPLY_STATUS_ARM_REFUSED")
           | ((jd_const("JD_REASON_PERIOD") | jd_const("JD_REASON_WINDOW"))
              << jd_const("JD_APPLY_STATUS_ARM_REASON_SHIFT")));
  rd("IRQ_STATUS", data);
  check_eq("ARM_REFUSED raised by the check", data & jd_const("JD_IRQ_ARM_REFUSED"),
           jd_const("JD_IRQ_ARM_REFUSED"));
  wr("CTRL", 0);
  wr("PERIOD_NS", reset_of("PERIOD_NS"));
  wr("T0_NS", 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Check every read-write register against its reset value
task automatic top_rw_unchanged();
  int unsigned offset, mask, reset;
  int access;
  logic [31:0] data;
  bit err;
  for (int i = 0; i < jd_reg_count(); i++) begin
    jd_reg_info(i, offset, mask, reset, access);
    if (access != AccRw) continue;
    apb_read(12'(offset), data, err);
    check_eq($sformatf("%s after the sweep", jd_reg_name(i)), data, reset);
  end
endtask

task automatic run_top();
  logic [31:0] data;
  bit err;

  // Access in the first cycle after reset
  $display("tb_regs: reset, then a read in the first cycle after reset");
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = 12'(jd_reg("ID"));
  @(negedge clk);
  penable = 1'b1;
  while (pready !== 1'b1) begin
    apb_waits++;
    @(negedge clk);
  end
  check_eq("ID read in the first cycle after reset", prdata, reset_of("ID"));
  check_true("ID read gave PSLVERR", pslverr === 1'b0);
  $display("tb_regs: first access completed after %0d wait states", apb_waits);
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;

  // STATUS read with its setup in the first ready cycle, while the units leave reset
  $display("tb_regs: reset, then a STATUS read in the first ready cycle");
  rst_n = 1'b0;
  repeat (4) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
  while (pready !== 1'b1) @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b0;
  paddr = 12'(jd_reg("STATUS"));
  @(negedge clk);
  penable = 1'b1;
  check_true("pready_o low in the second ready cycle", pready === 1'b1);
  check_true("STATUS read in the first ready cycle gave PSLVERR", pslverr === 1'b0);
  check_eq("STATUS.IDLE read in the first ready cycle", prdata & jd_const("JD_STATUS_IDLE"),
           jd_const("JD_STATUS_IDLE"));
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  apb_waits = 0;

  top_reset_values();
  top_read_only();
  top_read_write();
  top_interrupts();
  top_apply_and_coef();
  top_unmapped();
  check_eq("wait states after reset", apb_waits, 0);

  // Check that the sweep left every read-write register alone
  wr("COEF_ADDR", 0);
  top_rw_unchanged();
endtask

// Pending APPLY settled by a refused ARM, through the ports

// Count launch gates on the serializer port by their first nonzero word
int unsigned gate_starts = 0;
logic gate_high = 1'b0;
always @(posedge clk) begin
  if (!rst_n) begin
    gate_high <= 1'b0;
  end else begin
    if (launch_word != '0 && !gate_high) gate_starts <= gate_starts + 1;
    gate_high <= launch_word != '0;
  end
end

function automatic logic [31:0] lock_irqs();
  return jd_const("JD_IRQ_APPLIED") | jd_const("JD_IRQ_REJECTED") | jd_const("JD_IRQ_ARM_REFUSED");
endfunction

function automatic logic [31:0] lock_status_bits();
  return jd_const("JD_STATUS_IDLE") | jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_ARMED")
      | jd_const("JD_STATUS_APPLY_PENDING");
endfunction

// Check the control bits of STATUS, APPLY_STATUS and the APPLY and ARM interrupts
task automatic expect_lock(string what, logic [31:0] status, logic [31:0] apply_status,
                           logic [31:0] irqs);
  logic [31:0] data;
  rd("STATUS", data);
  check_eq($sformatf("%s: STATUS control bits", what), data & lock_status_bits(), status);
  rd("APPLY_STATUS", data);
  check_eq($sformatf("%s: APPLY_STATUS", what), data, apply_status);
  rd("IRQ_STATUS", data);
  check_eq($sformatf("%s: APPLIED, REJECTED and ARM_REFUSED", what), data & lock_irqs(), irqs);
endtask

// Place T0 ahead of the time base by the given number of nanoseconds
task automatic place_t0(int unsigned ahead);
  logic [31:0] sec_lo, sec_hi, ns;
  rd("TIME_SEC_LO", sec_lo);
  rd("TIME_SEC_HI", sec_hi);
  rd("TIME_NS", ns);
  ns += ahead;
  if (ns >= 1_000_000_000) begin
    ns -= 1_000_000_000;
    {sec_hi, sec_lo} = {sec_hi, sec_lo} + 1;
  end
  wr("T0_SEC_LO", sec_lo);
  wr("T0_SEC_HI", sec_hi);
  wr("T0_NS", ns);
endtask

// Reset, then enable with a short window that passes every check and the scheduler disarmed
task automatic lock_setup(string what);
  $display("tb_regs: %s", what);
  apply_reset(4);
  wait_cycles(100);
  wr("PERIOD_NS", 10_000);
  wr("WIN_LENGTH", 256);
  wr("TRACE_COUNT", 256);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
endtask

// Write a failing value and APPLY it, after which the corrected value is refused
task automatic lock_apply(string what, string field, logic [31:0] bad, logic [31:0] good,
                          logic [31:0] status, logic [31:0] apply_status);
  wr(field, bad);
  wr("CMD", jd_const("JD_CMD_APPLY"));
  expect_lock($sformatf("%s, APPLY", what), status | jd_const("JD_STATUS_APPLY_PENDING"),
              apply_status, 0);
  wr_refused(field, good);
  expect_reg(field, bad);
endtask

// ARM on the failing set: refused, with the pending APPLY rejected for the same checks
task automatic lock_arm(string what, logic [3:0] reasons);
  bit err;
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true($sformatf("%s: ARM with ENABLE set while disarmed answered with PSLVERR", what), !err);
  wait_cycles(14);
  expect_lock($sformatf("%s, ARM on the failing set", what), jd_const("JD_STATUS_ENABLE"),
              apply_rejected_status(reasons) | arm_refused_status(reasons),
              jd_const("JD_IRQ_REJECTED") | jd_const("JD_IRQ_ARM_REFUSED"));
endtask

// Take the corrected write, ARM and wait for the first launch
task automatic lock_recover(string what, string field, logic [31:0] good, logic [3:0] reasons);
  logic [31:0] data, launched;
  bit err;
  int unsigned gates = gate_starts;
  apb_write(12'(jd_reg(field)), good, err);
  check_true($sformatf("%s: corrected %s write answered with PSLVERR", what, field), !err);
  expect_reg(field, good);
  place_t0(20_000);
  rd("CNT_LAUNCHED", launched);
  check_eq($sformatf("%s: launches before the ARM", what), launched, 0);
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  expect_lock($sformatf("%s, ARM on the corrected set", what),
              jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_ARMED"),
              apply_rejected_status(reasons) | jd_const("JD_APPLY_STATUS_ARM_OK"), 0);

  // Poll for the launch at T0, about 10,700 cycles ahead
  for (int n = 0; n < 8000 && launched == 0; n++) apb_read(12'(jd_reg("CNT_LAUNCHED")), launched, err);
  check_true($sformatf("%s: no launch within 24,000 cycles of the ARM", what), launched != 0);
  check_true($sformatf("%s: no launch gate on launch_ser_o", what), gate_starts > gates);
  rd("PULSE_INDEX_LO", data);
  check_eq($sformatf("%s: grid index of the first launch", what), data, 0);
  $display("tb_regs: %s: CNT_LAUNCHED %0d and %0d gate on launch_ser_o after the ARM", what,
           launched, gate_starts - gates);
endtask

// The fault's input: failing PERIOD_NS applied while disarmed
task automatic lock_disarmed_period();
  logic [3:0] period = 4'(jd_const("JD_REASON_PERIOD"));
  lock_setup("pending APPLY of PERIOD_NS 5,000 with the scheduler disarmed");
  lock_apply("period", "PERIOD_NS", 5_000, 10_000, jd_const("JD_STATUS_ENABLE"), 0);
  lock_arm("period", period);

  // DISARM and a drain leave the rejection as it was
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_DISARM"));
  wr("CTRL", 0);
  wait_idle("after the ARM on the failing period");
  expect_lock("period, drained", jd_const("JD_STATUS_IDLE"), apply_rejected_status(period) | arm_refused_status(period), 0);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  lock_recover("period", "PERIOD_NS", 10_000, period);
endtask

// Failing PERIOD_NS applied while armed, with DISARM before the first launch
task automatic lock_armed_period();
  logic [3:0] period = 4'(jd_const("JD_REASON_PERIOD"));
  logic [31:0] data;
  bit err;
  lock_setup("pending APPLY of PERIOD_NS 5,000 while armed, then DISARM");
  place_t0(100_000);
  wr("CMD", jd_const("JD_CMD_ARM"));
  wait_cycles(14);
  expect_lock("armed period, first ARM", jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_ARMED"),
              jd_const("JD_APPLY_STATUS_ARM_OK"), 0);
  lock_apply("armed period", "PERIOD_NS", 5_000, 10_000,
             jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_ARMED"), jd_const("JD_APPLY_STATUS_ARM_OK"));

  // An ARM refused for the armed scheduler leaves the APPLY pending
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true("armed period: ARM while armed gave no PSLVERR", err);
  wait_cycles(14);
  expect_lock("armed period, ARM while armed",
              jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_ARMED")
              | jd_const("JD_STATUS_APPLY_PENDING"),
              arm_refused_status(0), jd_const("JD_IRQ_ARM_REFUSED"));

  // DISARM ahead of the first launch leaves it pending too
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  wr("CMD", jd_const("JD_CMD_DISARM"));
  expect_lock("armed period, DISARM",
              jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_APPLY_PENDING"), arm_refused_status(0), 0);
  rd("CNT_LAUNCHED", data);
  check_eq("armed period: launches before the DISARM", data, 0);
  lock_arm("armed period", period);
  lock_recover("armed period", "PERIOD_NS", 10_000, period);
endtask

// Window and trace selection failures, each through its own field
task automatic lock_disarmed_field(string what, string field, logic [31:0] bad, logic [3:0] reasons);
  lock_setup($sformatf("pending APPLY of %s with the scheduler disarmed", what));
  lock_apply(what, field, bad, 0, jd_const("JD_STATUS_ENABLE"), 0);
  lock_arm(what, reasons);
  lock_recover(what, field, 0, reasons);
endtask

// Failing GAUGE applied, then an ARM refused with ENABLE clear
task automatic lock_enable_clear_gauge();
  logic [3:0] range = 4'(jd_const("JD_REASON_RANGE"));
  bit err;
  lock_setup("pending APPLY of GAUGE 0, ENABLE cleared and ARM refused");
  lock_apply("gauge", "GAUGE", 0, 1, jd_const("JD_STATUS_ENABLE"), 0);

  // Clearing ENABLE and an ARM refused for it leave the APPLY pending
  wr("CTRL", 0);
  apb_write(12'(jd_reg("CMD")), jd_const("JD_CMD_ARM"), err);
  check_true("gauge: ARM with ENABLE clear gave no PSLVERR", err);
  wait_cycles(14);
  expect_lock("gauge, ARM with ENABLE clear", jd_const("JD_STATUS_APPLY_PENDING"), arm_refused_status(0),
              jd_const("JD_IRQ_ARM_REFUSED"));
  wait_idle("with the GAUGE APPLY pending");
  wr("IRQ_STATUS", jd_const("JD_IRQ_ALL"));
  expect_lock("gauge, drained", jd_const("JD_STATUS_IDLE") | jd_const("JD_STATUS_APPLY_PENDING"),
              arm_refused_status(0), 0);
  wr("CTRL", jd_const("JD_CTRL_ENABLE"));
  expect_lock("gauge, enabled again",
              jd_const("JD_STATUS_ENABLE") | jd_const("JD_STATUS_APPLY_PENDING"), arm_refused_status(0), 0);
  wr_refused("GAUGE", 1);
  lock_arm("gauge", range);
  lock_recover("gauge", "GAUGE", 1, range);
endtask

task automatic run_apply_lock();
  lock_disarmed_period();
  lock_armed_period();
  lock_disarmed_field("WIN_OFFSET past the period", "WIN_OFFSET", 10_700,
                      4'(jd_const("JD_REASON_WINDOW")));
  lock_disarmed_field("TRACE_START at WIN_LENGTH", "TRACE_START", 256,
                      4'(jd_const("JD_REASON_TRACE")));
  lock_enable_clear_gauge();
  apply_reset(4);
endtask

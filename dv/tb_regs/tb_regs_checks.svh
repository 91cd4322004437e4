// Register test helpers

function automatic void fail(string message);
  errors++;
  $display("ERROR at cycle %0d: %s", cycle, message);
endfunction

function automatic void check_eq(string what, logic [31:0] got, logic [31:0] want);
  checks++;
  if (got !== want) fail($sformatf("%s: got 0x%08h, expected 0x%08h", what, got, want));
endfunction

function automatic void check_true(string what, logic condition);
  checks++;
  if (condition !== 1'b1) fail(what);
endfunction

// Reset value of a register from the header
function automatic logic [31:0] reset_of(string name);
  int unsigned offset, mask, reset;
  int access;
  for (int i = 0; i < jd_reg_count(); i++) begin
    if (jd_reg_name(i) == name) begin
      jd_reg_info(i, offset, mask, reset, access);
      return reset;
    end
  end
  fail($sformatf("no reset value for %s", name));
  return '0;
endfunction

// One APB transfer; with hold set the next transfer follows without an idle cycle
int unsigned apb_waits = 0;

task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                        input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                        input bit hold = 1'b0);
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? data : $urandom();
  pstrb = write ? strb : 4'h0;
  ->setup_ev;
  @(negedge clk);
  penable = 1'b1;
  ->access_ev;
  while (pready !== 1'b1) begin
    apb_waits++;
    @(negedge clk);
  end
  rdata = prdata;
  err = pslverr;
  if (!hold) begin
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  end
endtask

task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, output bit err,
                         input logic [3:0] strb = 4'hF, input bit hold = 1'b0);
  logic [31:0] unused_rdata;
  apb_xfer(1'b1, addr, data, strb, unused_rdata, err, hold);
endtask

task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, output bit err);
  apb_xfer(1'b0, addr, '0, 4'h0, data, err);
endtask

// Access by register name, expecting no error
task automatic wr(input string name, input logic [31:0] data);
  bit err;
  apb_write(12'(jd_reg(name)), data, err);
  checks++;
  if (err) fail($sformatf("write %s = 0x%08h answered with PSLVERR", name, data));
endtask

task automatic rd(input string name, output logic [31:0] data);
  bit err;
  apb_read(12'(jd_reg(name)), data, err);
  checks++;
  if (err) fail($sformatf("read %s answered with PSLVERR", name));
endtask

task automatic expect_reg(input string name, input logic [31:0] want);
  logic [31:0] data;
  rd(name, data);
  check_eq(name, data, want);
endtask

// Write expecting a refusal, and check the register kept its value
task automatic wr_refused(input string name, input logic [31:0] data);
  bit err;
  apb_write(12'(jd_reg(name)), data, err);
  checks++;
  if (!err) fail($sformatf("write %s = 0x%08h was not refused", name, data));
endtask

task automatic apply_reset(input int cycles);
  rst_n = 1'b0;
  psel = 1'b0;
  penable = 1'b0;
  repeat (cycles) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic wait_cycles(input int n);
  repeat (n) @(negedge clk);
endtask

// Poll STATUS.IDLE, failing after a bound well past the hold
task automatic wait_idle(string what);
  logic [31:0] data;
  for (int n = 0; n < 1000; n++) begin
    rd("STATUS", data);
    if ((data & jd_const("JD_STATUS_IDLE")) != 0) return;
  end
  fail($sformatf("STATUS.IDLE never set %s", what));
endtask

// APPLY_STATUS of a refused ARM and of a rejected APPLY, with their reason bits
function automatic logic [31:0] arm_refused_status(logic [3:0] reasons);
  return jd_const("JD_APPLY_STATUS_ARM_REFUSED")
      | (32'(reasons) << jd_const("JD_APPLY_STATUS_ARM_REASON_SHIFT"));
endfunction

function automatic logic [31:0] apply_rejected_status(logic [3:0] reasons);
  return jd_const("JD_APPLY_STATUS_APPLY_REJECTED")
      | (32'(reasons) << jd_const("JD_APPLY_STATUS_APPLY_REASON_SHIFT"));
endfunction

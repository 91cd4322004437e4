// Control unit test

module tb_regs_unit;
  import jd_pkg::*;

  `include "tb_regs_common.svh"

  // APB requester pins
  logic [ApbAddrWidth-1:0] paddr = '0;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [ApbDataWidth-1:0] pwdata = '0;
  logic [ApbDataWidth/8-1:0] pstrb = '0;
  logic pready;
  logic [ApbDataWidth-1:0] prdata;
  logic pslverr;
  logic irq;

  // Control unit alone, with the other units modelled here
  ring_t ring;
  ring_idx_t ring_cur_idx;
  logic unit_enable;
  cap_regs_t cap_regs;
  cap_status_t cap_status = '0;
  cap_events_t cap_events = '0;
  logic cap_idle = 1'b1;
  coef_wr_t coef_wr;
  launch_regs_t launch_regs;
  h_wr_t h_wr;
  logic [CompSets-1:0] comp_busy = '0;
  logic comp_idle = 1'b1;
  comp_events_t comp_events = '0;
  demod_events_t demod_events = '0;
  stream_events_t stream_events = '0;
  logic stream_idle = 1'b1;
  packer_events_t packer_events = '0;
  logic packer_idle = 1'b1;
  tb_regs_t tb_regs;
  step_t sw_step;
  logic step_busy;
  logic step_busy_forced = 1'b0;
  int step_busy_left = 0;
  tai_t tai_time = '0;
  sched_cmd_t sched_cmd;
  launch_t launch = '0;
  sched_status_t sched_status = '0;
  sched_events_t sched_events = '0;
  servo_regs_t servo_regs;
  servo_status_t servo_status = '0;
  servo_events_t servo_events = '0;

  jd_control u_unit (
      .clk_i(clk),
      .rst_ni(rst_n),
      .paddr_i(paddr),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(3'b000),
      .pready_o(pready),
      .prdata_o(prdata),
      .pslverr_o(pslverr),
      .ring_o(ring),
      .ring_cur_idx_o(ring_cur_idx),
      .enable_o(unit_enable),
      .cap_regs_o(cap_regs),
      .cap_status_i(cap_status),
      .cap_events_i(cap_events),
      .cap_idle_i(cap_idle),
      .coef_wr_o(coef_wr),
      .launch_regs_o(launch_regs),
      .h_wr_o(h_wr),
      .comp_busy_i(comp_busy),
      .comp_idle_i(comp_idle),
      .comp_events_i(comp_events),
      .demod_events_i(demod_events),
      .stream_events_i(stream_events),
      .stream_idle_i(stream_idle),
      .packer_events_i(packer_events),
      .packer_idle_i(packer_idle),
      .tb_regs_o(tb_regs),
      .sw_step_o(sw_step),
      .step_busy_i(step_busy),
      .time_i(tai_time),
      .sched_cmd_o(sched_cmd),
      .launch_i(launch),
      .sched_status_i(sched_status),
      .sched_events_i(sched_events),
      .servo_regs_o(servo_regs),
      .servo_status_i(servo_status),
      .servo_events_i(servo_events),
      .irq_o(irq)
  );

  `include "tb_regs_checks.svh"
  `include "tb_regs_unit.svh"
  `include "tb_regs_chirp.svh"

  // Run the test
  initial begin
    int unsigned seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "unit";
    void'($urandom(seed));
    $display("tb_regs_unit: test %s, seed %0d, %0d registers in the header", test, seed,
             jd_reg_count());
    if (test == "unit") run_unit();
    else if (test == "apply_arm") run_apply_arm();
    else run_chirp(test);
    if (jd_lookup_errors() != 0) fail("header lookups failed");
    $display("tb_regs_unit: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

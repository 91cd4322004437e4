// Time base port assertions

module jd_time_base_sva (
    input logic             clk_i,
    input logic             rst_ni,
    input jd_pkg::tb_regs_t tb_regs_i,
    input jd_pkg::tai_t     time_o,
    input jd_pkg::step_t    step_o,
    input jd_pkg::step_t    step_notice_o
);

  import jd_pkg::*;

  localparam int unsigned StepNotice = 7;

  // Nanoseconds below one second
  a_tb_ns_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) time_o.ns < NsWidth'(NsPerSecond))
  else $error("%m: a_tb_ns_range");

  // Time never decreases, except in the cycle that a step notice names and at the seconds wrap
  // verilog_format: off
  a_tb_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      $past(rst_ni) && !$past(step_o.valid, StepNotice) &&
      !(($past(time_o.sec) == '1) && (time_o.sec == '0)) |-> (time_o >= $past(time_o)))
  else $error("%m: a_tb_forward");
  // verilog_format: on

  // Keep the time, the notices and the addend of the last cycles
  tai_t time_q;
  step_t [StepNotice-1:0] notice_q;
  addend_t [3:0] addend_q;
  logic [2:0] age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_q <= '0;
      age_q <= '0;
    end else begin
      notice_q <= {notice_q[StepNotice-2:0], step_o};
      if (age_q != 3'd7) age_q <= age_q + 3'd1;
    end
  end

  always_ff @(posedge clk_i) begin
    time_q   <= time_o;
    addend_q <= {addend_q[2:0], tb_regs_i.addend};
  end

  // A forward step never moves the time back, whatever the seconds it adds below 2^46
  step_t applied;
  logic forward;
  logic [SecWidth-1:0] sec_gain;

  assign applied = notice_q[StepNotice-1].valid ? notice_q[StepNotice-1] : '0;
  assign forward = applied.valid && applied.sec >= 0 && applied.ns >= 0
                   && applied.sec < 48'sh4000_0000_0000;
  assign sec_gain = time_o.sec - time_q.sec;

  a_tb_forward_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q == 3'd7 && forward |->
                   (sec_gain != '0 && !sec_gain[SecWidth-1]) || (sec_gain == '0
                   && {time_o.ns, time_o.frac} >= {time_q.ns, time_q.frac}))
  else $error("%m: a_tb_forward_step");

  // Count time as one number of 2^-32 ns, which wraps with the seconds at 2^48 s
  localparam logic [127:0] Wrap = (128'(1) << 80) * 128'(NsPerSecond);

  function automatic logic [127:0] flat_time(tai_t value);
    return ((128'(value.sec) * 128'(NsPerSecond) + 128'(value.ns)) << 32) + 128'(value.frac);
  endfunction

  function automatic logic [127:0] flat_step(step_t value);
    logic signed [127:0] sec;
    logic signed [127:0] ns;
    sec = 128'(value.sec);
    ns  = 128'(value.ns);
    return ((sec * 128'sd1_000_000_000 + ns) << 32) + 128'(value.frac);
  endfunction

  // Time advances by the addend of four cycles back and by the step that the notice names
  logic [127:0] gain;
  logic [127:0] expected_gain;

  assign gain = (flat_time(time_o) + Wrap - flat_time(time_q)) % Wrap;
  assign expected_gain = ((128'(addend_q[3].ns) << 32) + 128'(addend_q[3].frac)
                          + flat_step(applied) + Wrap) % Wrap;

  a_tb_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_q == 3'd7 |-> gain == expected_gain)
  else $error("%m: a_tb_count");

  // Every applied step is announced a launch lead ahead, with the same fields
  // verilog_format: off
  a_tb_notice_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_notice_o.valid |-> ##LaunchLeadCycles
                   step_o == $past(step_notice_o, LaunchLeadCycles))
  else $error("%m: a_tb_notice_ahead");

  a_tb_notice_before :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   step_o.valid |-> $past(step_notice_o, LaunchLeadCycles) == step_o)
  else $error("%m: a_tb_notice_before");
  // verilog_format: on

endmodule

bind jd_time_base jd_time_base_sva u_time_base_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .tb_regs_i    (tb_regs_i),
    .time_o       (time_o),
    .step_o       (step_o),
    .step_notice_o(step_notice_o)
);

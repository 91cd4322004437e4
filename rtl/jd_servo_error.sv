// Servo phase error

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_servo_error (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       stamp_new_i,
    input  logic               [  jd_pkg::NsWidth-1:0] phase_ns_i,
    input  logic               [jd_pkg::FracWidth-1:0] phase_frac_i,
    input  logic               [  jd_pkg::NsWidth-1:0] interval_i,
    input  logic               [  jd_pkg::NsWidth-1:0] half_i,
    input  logic               [                 15:0] lock_thresh_i,
    input  logic               [                 15:0] accept_win_i,
    output jd_pkg::servo_err_t                         err_o
);

`ifndef SYNTHESIS
  `define JD_ERR_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_ERR_ASSERT(name, prop)
`endif

  import jd_pkg::*;

  localparam int unsigned SignedNs = NsWidth + 1;

  logic valid1_q;
  logic [NsWidth-1:0] ns1_q;
  logic [FracWidth-1:0] frac1_q;
  logic upper1_q;
  logic signed [SignedNs-1:0] wrapped1_q;

  logic valid2_q;
  logic signed [SignedNs-1:0] ns2_q;
  logic [FracWidth-1:0] frac2_q;

  logic signed [ServoErrWidth-1:0] e16;
  logic signed [ServoErrWidth-1:0] thresh;
  logic signed [SignedNs-1:0] window;
  logic out_of_range;

  // Compare with half the interval and form the wrapped value
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      ns1_q <= '0;
      frac1_q <= '0;
      upper1_q <= 1'b0;
      wrapped1_q <= '0;
    end else begin
      valid1_q <= stamp_new_i;
      if (stamp_new_i) begin
        ns1_q <= phase_ns_i;
        frac1_q <= phase_frac_i;
        upper1_q <= phase_ns_i >= half_i;
        wrapped1_q <= $signed({1'b0, phase_ns_i}) - $signed({1'b0, interval_i});
      end
    end
  end

  // Pick the nearest boundary
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid2_q <= 1'b0;
      ns2_q <= '0;
      frac2_q <= '0;
    end else begin
      valid2_q <= valid1_q;
      if (valid1_q) begin
        ns2_q   <= upper1_q ? wrapped1_q : $signed({1'b0, ns1_q});
        frac2_q <= frac1_q;
      end
    end
  end

  // Test the error and negate it for the step
  assign e16 = {ns2_q, frac2_q[FracWidth-1:FracWidth-16]};
  assign thresh = ServoErrWidth'({lock_thresh_i, 8'd0});
  assign window = SignedNs'(accept_win_i);
  assign out_of_range = (ns2_q < -SignedNs'(32768)) || (ns2_q > SignedNs'(32767));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o.valid <= valid2_q;
      if (valid2_q) begin
        err_o.e16 <= e16;
        err_o.out_of_range <= out_of_range;
        if (out_of_range) begin
          err_o.e32 <= ns2_q[SignedNs-1] ? 32'sh8000_0000 : 32'sh7FFF_FFFF;
        end else begin
          err_o.e32 <= e16[31:0];
        end
        err_o.under <= (e16 < thresh) && (e16 > -thresh);
        err_o.in_window <= (ns2_q >= -window)
                           && ((ns2_q < window) || (ns2_q == window && frac2_q[FracWidth-1-:16] == '0));
        err_o.step_ns <= ~ns2_q + SignedNs'(frac2_q == '0);
        err_o.step_frac <= -frac2_q;
      end
    end
  end

  // Invariants
  `JD_ERR_ASSERT(a_error_range, valid2_q |-> ns2_q < $signed({1'b0, half_i}) && ns2_q >= $signed
                                ({1'b0, half_i}) - $signed({1'b0, interval_i}))
  `JD_ERR_ASSERT(a_saturate, err_o.valid && !err_o.out_of_range |-> 47'(err_o.e32) == err_o.e16)

  `undef JD_ERR_ASSERT

endmodule

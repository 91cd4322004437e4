// Time base formal harness

module jd_time_base_formal (
    input logic          clk_i,
    input jd_pkg::step_t sw_step_i,
    input jd_pkg::step_t servo_step_i
);

  import jd_pkg::*;

  localparam int unsigned StepNotice = 7;
  localparam addend_t ProductAddend = '{ns: 4'd1, frac: 32'hE000_0000};

  // Run at the product addend with the shortest reference interval
  tb_regs_t tb_regs;

  always_comb begin
    tb_regs = '0;
    tb_regs.addend = ProductAddend;
    tb_regs.ref_interval = 30'd1000;
    tb_regs.pps_width = 16'd4267;
  end

  // Hold reset for the first two cycles
  logic [1:0] reset_count = '0;
  logic rst_n;
  always_ff @(posedge clk_i) if (reset_count != 2'd3) reset_count <= reset_count + 2'd1;
  assign rst_n = reset_count == 2'd3;

  // Device under proof
  tai_t time_now;
  step_t step;
  logic [NsWidth-1:0] ref_phase_ns;
  logic [FracWidth-1:0] ref_phase_frac;
  logic step_busy;
  logic [SerBins-1:0] pps_out_ser;

  jd_time_base u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .tb_regs_i       (tb_regs),
      .sw_step_i       (sw_step_i),
      .servo_step_i    (servo_step_i),
      .time_o          (time_now),
      .step_o          (step),
      .ref_phase_ns_o  (ref_phase_ns),
      .ref_phase_frac_o(ref_phase_frac),
      .step_busy_o     (step_busy),
      .pps_out_ser_o   (pps_out_ser)
  );

  // Remember the last cycle's inputs and time, and the step notices of the last seven cycles
  step_t sw_step_q;
  logic busy_q;
  logic prev_valid_q;
  tai_t prev_time_q;
  logic [StepNotice-1:0] notice_q;

  always_ff @(posedge clk_i) begin
    sw_step_q <= sw_step_i;
    busy_q <= step_busy;
    if (!rst_n) begin
      prev_valid_q <= 1'b0;
      notice_q <= '0;
    end else begin
      prev_valid_q <= 1'b1;
      notice_q <= {notice_q[StepNotice-2:0], step.valid};
    end
    prev_time_q <= time_now;
  end

  // Count the first cycles after reset
  logic [6:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q != 7'd127) begin
      age_q <= age_q + 7'd1;
    end
  end

  // Hold software steps until taken, leave servo steps free
  always_comb begin
    if (rst_n) begin
      if (prev_valid_q && sw_step_q.valid) begin
        if (busy_q) begin
          assume (sw_step_i == sw_step_q);
        end else begin
          assume (!sw_step_i.valid);
        end
      end
`ifdef LATE
      // Send no request until the reset resynchronization has ended, 67 cycles after reset
      if (age_q < 7'd70) assume (!sw_step_i.valid && !servo_step_i.valid);
`endif
    end else begin
      assume (!sw_step_i.valid && !servo_step_i.valid);
    end
  end

  // Time is stepped only in the cycle that the notice names
  logic stepped;
  logic sec_wrapped;

  assign stepped = notice_q[StepNotice-1];
  assign sec_wrapped = (prev_time_q.sec == '1) && (time_now.sec == '0);

  always_comb begin
    if (rst_n) begin
      assert (time_now.ns < 30'(NsPerSecond));
      if (prev_valid_q && !stepped && !sec_wrapped) assert (time_now >= prev_time_q);

`ifdef REACH_STEP_BACK
      // Deliberately false, to show that a backward step takes place within the depth
      assert (!(prev_valid_q && stepped && time_now < prev_time_q));
`endif
`ifdef REACH_ROLLOVER
      // Deliberately false, to show that the nanoseconds roll over within the depth
      assert (!(prev_valid_q && !stepped && time_now.sec != prev_time_q.sec));
`endif
    end
  end

endmodule

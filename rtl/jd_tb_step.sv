// Time step precompute

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_step (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  logic                                   restart_i,
    input  logic                                   retry_i,
    input  jd_pkg::step_t                          step_i,
    input  jd_pkg::tai_t                           time_i,
    input  jd_pkg::addend_t                        addend_i,
    input  logic             [jd_pkg::NsWidth-1:0] interval_i,
    input  jd_tb_pkg::mult_t                       ser_lead_i,
    output logic                                   busy_o,
    output logic                                   early_o,
    output jd_pkg::step_t                          step_notice_o,
    output jd_pkg::step_t                          step_o,
    output logic                                   x_preload_o,
    output logic                                   x_load_o,
    output jd_tb_pkg::span_t                       x_value_o,
    output logic                                   phase_preload_o,
    output logic                                   phase_load_o,
    output jd_tb_pkg::span_t                       phase_value_o,
    output logic                                   time_load_o,
    output jd_pkg::tai_t                           time_value_o,
    output logic                                   time_top_o
);

`ifndef SYNTHESIS
  `define JD_STEP_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_STEP_ASSERT(name, prop)
`endif

  import jd_pkg::*;
  import jd_tb_pkg::*;

  localparam int unsigned SequenceWidth = 6;
  localparam int unsigned DivisorWidth = 2 * NsWidth - 1;
  localparam int unsigned AluWidth = 33;
  localparam int unsigned TopBlock = (NsPerSecond - 64) / 64;
  localparam logic signed [31:0] Billion = 32'sd1_000_000_000;

  // Sequence points, in cycles after the request
  localparam int unsigned AtFrac = 1;
  localparam int unsigned AtRunFrac = 2;
  localparam int unsigned AtNs = 3;
  localparam int unsigned AtRunNs = 4;
  localparam int unsigned AtOver = 5;
  localparam int unsigned AtOverAgain = 6;
  localparam int unsigned AtUnder = 7;
  localparam int unsigned AtDivStart = 8;
  localparam int unsigned AtDivEnd = AtDivStart + NsWidth;
  localparam int unsigned AtPhase = AtDivEnd + 1;
  localparam int unsigned AtPhaseFrac = AtPhase + 1;
  localparam int unsigned AtLeadFrac = AtPhaseFrac + 1;
  localparam int unsigned AtLeadNs = AtLeadFrac + 1;
  localparam int unsigned AtLeadWrap = AtLeadNs + 1;
  localparam int unsigned AtSecLow = AtLeadWrap + 1;
  localparam int unsigned AtSecHigh = AtSecLow + 1;
  localparam int unsigned AtNewSecLow = AtSecHigh + 1;
  localparam int unsigned AtNewSecHigh = AtNewSecLow + 1;
  localparam int unsigned AtFlags = AtNewSecHigh + 1;
  localparam int unsigned AtNotice = StepLatency - StepNotice - 1;
  localparam int unsigned AtEarlyNotice = AtNotice - jd_pkg::LaunchLeadCycles;
  localparam int unsigned AtTimeLoad = StepLatency - 1;

  logic [SequenceWidth-1:0] count_q;
  step_t request_q;
  tai_t snap_q;
  addend_t addend_q;
  logic [NsWidth-1:0] interval_q;

  logic carry1_q;
  logic carry2_q;
  logic [31:0] frac_q;
  logic signed [32:0] ns_q;
  logic [NsWidth-1:0] new_ns_q;
  logic signed [2:0] adjust_q;
  logic [24:0] sec_low_q;
  logic [23:0] sec_high_q;
  logic [24:0] new_sec_low_q;
  logic [23:0] new_sec_high_q;

  logic [NsWidth-1:0] remainder_q;
  logic [DivisorWidth-1:0] divisor_q;
  span_t phase_count_q;
  span_t lead_q;
  logic borrow_q;
  span_t x_count_q;
  logic top_flag_q;

  logic [9:0] run_ns;
  logic [31:0] run_frac;
  logic [47:0] adjust_wide;
  mult_t lead_round;
  logic dividing;
  logic [AluWidth-1:0] alu_a;
  logic [AluWidth-1:0] alu_b;
  logic alu_carry;
  logic [AluWidth-1:0] alu_sum;
  logic unused;

  // Advance over the 64 cycles, which is 64 addends
  assign run_ns = {addend_q.ns, addend_q.frac[31:26]};
  assign run_frac = {addend_q.frac[25:0], 6'd0};
  assign adjust_wide = {{45{adjust_q[2]}}, adjust_q};
  assign lead_round = ser_lead_i + mult_t'(7);

  // Count the sequence, or drop it to start again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (restart_i) begin
      count_q <= '0;
    end else if (count_q != '0) begin
      count_q <= count_q + 1'b1;
    end else if (start_i) begin
      count_q <= 1;
    end
  end

  // Capture the request, and keep it when a dropped sequence starts again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      snap_q <= '0;
      addend_q <= '0;
      interval_q <= '0;
    end else if (start_i && count_q == '0) begin
      if (!retry_i) begin
        request_q <= step_i;
      end
      snap_q <= time_i;
      addend_q <= addend_i;
      interval_q <= interval_i;
    end
  end

  // Choose the operands of the one adder, one operation per cycle
  // Subtractions take the inverted operand and a carry-in of 1, so bit 32 of the sum is the
  // borrow or the sign.
  assign dividing = count_q > SequenceWidth'(AtDivStart) && count_q <= SequenceWidth'(AtDivEnd);

  always_comb begin
    alu_a = '0;
    alu_b = '0;
    alu_carry = 1'b0;
    case (count_q)
      SequenceWidth'(AtFrac): begin
        alu_a = {1'b0, snap_q.frac};
        alu_b = {1'b0, request_q.frac};
      end
      SequenceWidth'(AtRunFrac): begin
        alu_a = {1'b0, frac_q};
        alu_b = {1'b0, run_frac};
      end
      SequenceWidth'(AtNs): begin
        alu_a = {3'd0, snap_q.ns};
        alu_b = 33'(request_q.ns);
        alu_carry = carry1_q;
      end
      SequenceWidth'(AtRunNs): begin
        alu_a = ns_q;
        alu_b = {23'd0, run_ns};
        alu_carry = carry2_q;
      end
      SequenceWidth'(AtOver), SequenceWidth'(AtOverAgain): begin
        alu_a = ns_q;
        alu_b = ~33'(Billion);
        alu_carry = 1'b1;
      end
      SequenceWidth'(AtUnder): begin
        alu_a = ns_q;
        alu_b = 33'(Billion);
      end
      SequenceWidth'(AtPhase): begin
        alu_a = {3'd0, interval_q};
        alu_b = ~{3'd0, remainder_q};
        alu_carry = frac_q == '0;
      end
      SequenceWidth'(AtPhaseFrac): begin
        alu_b = ~{1'b0, frac_q};
        alu_carry = 1'b1;
      end
      SequenceWidth'(AtLeadFrac): begin
        alu_a = {1'b0, phase_count_q.frac};
        alu_b = ~{1'b0, lead_q.frac};
        alu_carry = 1'b1;
      end
      SequenceWidth'(AtLeadNs): begin
        alu_a = 33'(phase_count_q.ns);
        alu_b = ~33'(lead_q.ns);
        alu_carry = !borrow_q;
      end
      SequenceWidth'(AtLeadWrap): begin
        alu_a = 33'(x_count_q.ns);
        alu_b = {3'd0, interval_q};
      end
      SequenceWidth'(AtSecLow): begin
        alu_a = {9'd0, snap_q.sec[23:0]};
        alu_b = {9'd0, request_q.sec[23:0]};
      end
      SequenceWidth'(AtSecHigh): begin
        alu_a = {9'd0, snap_q.sec[47:24]};
        alu_b = {9'd0, request_q.sec[47:24]};
        alu_carry = sec_low_q[24];
      end
      SequenceWidth'(AtNewSecLow): begin
        alu_a = {9'd0, sec_low_q[23:0]};
        alu_b = {9'd0, adjust_wide[23:0]};
      end
      SequenceWidth'(AtNewSecHigh): begin
        alu_a = {9'd0, sec_high_q};
        alu_b = {9'd0, adjust_wide[47:24]};
        alu_carry = new_sec_low_q[24];
      end
      default: begin
        if (dividing) begin
          alu_a = {3'd0, remainder_q};
          alu_b = ~{3'd0, divisor_q[NsWidth-1:0]};
          alu_carry = 1'b1;
        end
      end
    endcase
  end

  assign alu_sum = alu_a + alu_b + AluWidth'(alu_carry);

  // Add the step and the run to the snapshot, then bring the nanoseconds into range
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry1_q <= 1'b0;
      carry2_q <= 1'b0;
      frac_q <= '0;
      ns_q <= '0;
      new_ns_q <= '0;
      adjust_q <= '0;
      sec_low_q <= '0;
      sec_high_q <= '0;
      new_sec_low_q <= '0;
      new_sec_high_q <= '0;
    end else begin
      case (count_q)
        SequenceWidth'(AtFrac): {carry1_q, frac_q} <= alu_sum;
        SequenceWidth'(AtRunFrac): {carry2_q, frac_q} <= alu_sum;
        SequenceWidth'(AtNs), SequenceWidth'(AtRunNs): ns_q <= alu_sum;
        // Subtract 10^9 up to twice, because the time, the step and the run can reach 2·10^9
        SequenceWidth'(AtOver): begin
          if (!alu_sum[AluWidth-1]) begin
            ns_q <= alu_sum;
            adjust_q <= 3'sd1;
          end else begin
            adjust_q <= 3'sd0;
          end
        end
        SequenceWidth'(AtOverAgain): begin
          if (!alu_sum[AluWidth-1]) begin
            ns_q <= alu_sum;
            adjust_q <= adjust_q + 3'sd1;
          end
        end
        SequenceWidth'(AtUnder): begin
          if (ns_q[AluWidth-1]) begin
            new_ns_q <= alu_sum[NsWidth-1:0];
            adjust_q <= -3'sd1;
          end else begin
            new_ns_q <= ns_q[NsWidth-1:0];
          end
        end
        SequenceWidth'(AtSecLow): sec_low_q <= alu_sum[24:0];
        SequenceWidth'(AtSecHigh): sec_high_q <= alu_sum[23:0];
        SequenceWidth'(AtNewSecLow): new_sec_low_q <= alu_sum[24:0];
        SequenceWidth'(AtNewSecHigh): new_sec_high_q <= alu_sum[23:0];
        default: ;
      endcase
    end
  end

  // Reduce the new nanoseconds modulo the interval, one quotient bit per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remainder_q <= '0;
      divisor_q   <= '0;
    end else if (count_q == SequenceWidth'(AtDivStart)) begin
      remainder_q <= new_ns_q;
      divisor_q   <= DivisorWidth'(interval_q) << (NsWidth - 1);
    end else if (dividing) begin
      if (divisor_q[DivisorWidth-1:NsWidth] == '0 && !alu_sum[AluWidth-1]) begin
        remainder_q <= alu_sum[NsWidth-1:0];
      end
      divisor_q <= divisor_q >> 1;
    end
  end

  // Form the phase countdown, the PPS countdown and the time flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_count_q <= '0;
      lead_q <= '0;
      borrow_q <= 1'b0;
      x_count_q <= '0;
      top_flag_q <= 1'b0;
    end else begin
      case (count_q)
        SequenceWidth'(AtPhase): begin
          if (remainder_q == '0 && frac_q == '0) begin
            phase_count_q.ns <= '0;
          end else begin
            phase_count_q.ns <= alu_sum[31:0];
          end
          lead_q.ns   <= $signed(32'(lead_round[MultWidth-1:35]));
          lead_q.frac <= lead_round[34:3];
        end
        SequenceWidth'(AtPhaseFrac): phase_count_q.frac <= alu_sum[31:0];
        SequenceWidth'(AtLeadFrac): {borrow_q, x_count_q.frac} <= alu_sum;
        SequenceWidth'(AtLeadNs): x_count_q.ns <= alu_sum[31:0];
        SequenceWidth'(AtLeadWrap): begin
          if (x_count_q.ns[31]) begin
            x_count_q.ns <= alu_sum[31:0];
          end
        end
        SequenceWidth'(AtFlags): begin
          top_flag_q <= (new_ns_q[NsWidth-1:6] == (NsWidth - 6)'(TopBlock));
        end
        default: ;
      endcase
    end
  end

  // Announce the step ahead of the load, and once more a launch lead earlier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_o <= '0;
      step_notice_o <= '0;
    end else begin
      step_o <= '0;
      step_notice_o <= '0;
      if (count_q == SequenceWidth'(AtNotice)) begin
        step_o <= request_q;
      end
      if (count_q == SequenceWidth'(AtEarlyNotice)) begin
        step_notice_o <= request_q;
      end
    end
  end

  assign unused = ^{lead_round[2:0]};

  assign busy_o = (count_q != '0);
  assign early_o = (count_q == SequenceWidth'(1)) || (count_q == SequenceWidth'(2));
  assign x_preload_o = (count_q == SequenceWidth'(AtTimeLoad - 3));
  assign x_load_o = (count_q == SequenceWidth'(AtTimeLoad - 2));
  assign x_value_o = x_count_q;
  assign phase_preload_o = (count_q == SequenceWidth'(AtTimeLoad - 2));
  assign phase_load_o = (count_q == SequenceWidth'(AtTimeLoad - 1));
  assign phase_value_o = phase_count_q;
  assign time_load_o = (count_q == SequenceWidth'(AtTimeLoad));
  assign time_value_o = '{
          sec: {new_sec_high_q, new_sec_low_q[23:0]},
          ns: new_ns_q,
          frac: frac_q
      };
  assign time_top_o = top_flag_q;

  // Invariants
  `JD_STEP_ASSERT(a_notice_once, step_o.valid |-> count_q == SequenceWidth'(AtNotice + 1))
  `JD_STEP_ASSERT(a_early_notice_once,
                  step_notice_o.valid |-> count_q == SequenceWidth'(AtEarlyNotice + 1))
  `JD_STEP_ASSERT(a_request_kept, count_q > SequenceWidth'(AtEarlyNotice) |-> $stable(request_q))
  `JD_STEP_ASSERT(a_restart_early, restart_i |-> early_o)
  `JD_STEP_ASSERT(a_start_idle, start_i |-> count_q == '0)
  `JD_STEP_ASSERT(a_ns_in_range,
                  count_q > SequenceWidth'(AtDivStart) |-> new_ns_q < NsWidth'(NsPerSecond))
  `JD_STEP_ASSERT(
      a_remainder_in_range,
      count_q == SequenceWidth'(AtPhase) && interval_q != '0 |-> remainder_q < interval_q)
  `JD_STEP_ASSERT(a_one_adjust,
                  count_q == SequenceWidth'(AtUnder) && ns_q[AluWidth-1] |-> adjust_q == 3'sd0)

  `undef JD_STEP_ASSERT

endmodule

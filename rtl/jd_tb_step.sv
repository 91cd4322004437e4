// Time step precompute

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_step (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   start_i,
    input  jd_pkg::step_t                          step_i,
    input  jd_pkg::tai_t                           time_i,
    input  jd_pkg::addend_t                        addend_i,
    input  logic             [jd_pkg::NsWidth-1:0] interval_i,
    input  jd_tb_pkg::mult_t                       ser_lead_i,
    output logic                                   busy_o,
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
  localparam int unsigned TopBlock = (NsPerSecond - 64) / 64;
  localparam logic signed [31:0] Billion = 32'sd1_000_000_000;

  // Sequence points, in cycles after the request
  localparam int unsigned AtDivStart = 6;
  localparam int unsigned AtDivEnd = AtDivStart + NsWidth;
  localparam int unsigned AtPhase = AtDivEnd + 1;
  localparam int unsigned AtLeadFrac = AtPhase + 1;
  localparam int unsigned AtLeadNs = AtLeadFrac + 1;
  localparam int unsigned AtLeadWrap = AtLeadNs + 1;
  localparam int unsigned AtFlags = AtLeadWrap + 1;
  localparam int unsigned AtNotice = StepLatency - StepNotice - 1;
  localparam int unsigned AtTimeLoad = StepLatency - 1;

  logic [SequenceWidth-1:0] count_q;
  step_t request_q;
  tai_t snap_q;
  addend_t addend_q;
  logic [NsWidth-1:0] interval_q;

  logic carry1_q;
  logic carry2_q;
  logic [31:0] frac1_q;
  logic [31:0] frac2_q;
  logic [24:0] sec_low_q;
  logic [23:0] sec_high_q;
  logic signed [32:0] ns1_q;
  logic signed [32:0] ns2_q;
  logic [NsWidth-1:0] new_ns_q;
  logic signed [1:0] adjust_q;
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
  logic signed [32:0] ns_over;
  logic signed [32:0] ns_under;
  mult_t lead_round;
  logic unused;

  // Advance over the 64 cycles, which is 64 addends
  assign run_ns = {addend_q.ns, addend_q.frac[31:26]};
  assign run_frac = {addend_q.frac[25:0], 6'd0};
  assign adjust_wide = {{46{adjust_q[1]}}, adjust_q};
  assign lead_round = ser_lead_i + mult_t'(7);
  assign ns_over = ns2_q - 33'(Billion);
  assign ns_under = ns2_q + 33'(Billion);

  // Count the sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_q != '0) begin
      count_q <= count_q + 1'b1;
    end else if (start_i) begin
      count_q <= 1;
    end
  end

  // Capture the request
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
      snap_q <= '0;
      addend_q <= '0;
      interval_q <= '0;
    end else if (start_i && count_q == '0) begin
      request_q <= step_i;
      snap_q <= time_i;
      addend_q <= addend_i;
      interval_q <= interval_i;
    end
  end

  // Add the step and the run to the snapshot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry1_q <= 1'b0;
      carry2_q <= 1'b0;
      frac1_q <= '0;
      frac2_q <= '0;
      sec_low_q <= '0;
      sec_high_q <= '0;
      ns1_q <= '0;
      ns2_q <= '0;
      new_ns_q <= '0;
      adjust_q <= '0;
      new_sec_low_q <= '0;
      new_sec_high_q <= '0;
    end else begin
      case (count_q)
        1: begin
          {carry1_q, frac1_q} <= {1'b0, snap_q.frac} + {1'b0, request_q.frac};
          sec_low_q <= {1'b0, snap_q.sec[23:0]} + {1'b0, request_q.sec[23:0]};
        end
        2: begin
          {carry2_q, frac2_q} <= {1'b0, frac1_q} + {1'b0, run_frac};
          ns1_q <= $signed({3'd0, snap_q.ns}) + 33'(request_q.ns) + $signed({32'd0, carry1_q});
          sec_high_q <= snap_q.sec[47:24] + request_q.sec[47:24] + 24'(sec_low_q[24]);
        end
        3: ns2_q <= ns1_q + $signed({23'd0, run_ns}) + $signed({32'd0, carry2_q});
        4: begin
          if (!ns_over[32]) begin
            new_ns_q <= ns_over[NsWidth-1:0];
            adjust_q <= 2'sd1;
          end else if (ns2_q[32]) begin
            new_ns_q <= ns_under[NsWidth-1:0];
            adjust_q <= -2'sd1;
          end else begin
            new_ns_q <= ns2_q[NsWidth-1:0];
            adjust_q <= 2'sd0;
          end
        end
        6: new_sec_low_q <= {1'b0, sec_low_q[23:0]} + {1'b0, adjust_wide[23:0]};
        7: new_sec_high_q <= sec_high_q + adjust_wide[47:24] + 24'(new_sec_low_q[24]);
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
    end else if (count_q > SequenceWidth'(AtDivStart) && count_q <= SequenceWidth'(AtDivEnd)) begin
      if (divisor_q[DivisorWidth-1:NsWidth] == '0 && divisor_q[NsWidth-1:0] <= remainder_q) begin
        remainder_q <= remainder_q - divisor_q[NsWidth-1:0];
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
          if (remainder_q == '0 && frac2_q == '0) begin
            phase_count_q <= '0;
          end else begin
            phase_count_q.ns <= $signed(
                {2'd0, interval_q}
            ) - $signed(
                {2'd0, remainder_q}
            ) - $signed(
                {31'd0, frac2_q != '0}
            );
            phase_count_q.frac <= -frac2_q;
          end
          lead_q.ns   <= $signed(32'(lead_round[MultWidth-1:35]));
          lead_q.frac <= lead_round[34:3];
        end
        SequenceWidth'(AtLeadFrac): begin
          {borrow_q, x_count_q.frac} <= {1'b0, phase_count_q.frac} - {1'b0, lead_q.frac};
        end
        SequenceWidth'(AtLeadNs): begin
          x_count_q.ns <= phase_count_q.ns - lead_q.ns - $signed({31'd0, borrow_q});
        end
        SequenceWidth'(AtLeadWrap): begin
          if (x_count_q.ns[31]) begin
            x_count_q.ns <= x_count_q.ns + $signed({2'd0, interval_q});
          end
        end
        SequenceWidth'(AtFlags): begin
          top_flag_q <= (new_ns_q[NsWidth-1:6] == (NsWidth - 6)'(TopBlock));
        end
        default: ;
      endcase
    end
  end

  // Announce the step ahead of the load
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_o <= '0;
    end else begin
      step_o <= '0;
      if (count_q == SequenceWidth'(AtNotice)) begin
        step_o <= request_q;
      end
    end
  end

  assign unused = ^{ns_over[31:NsWidth], ns_under[32:NsWidth], lead_round[2:0]};

  assign busy_o = (count_q != '0);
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
          frac: frac2_q
      };
  assign time_top_o = top_flag_q;

  // Invariants
  `JD_STEP_ASSERT(a_notice_once, step_o.valid |-> count_q == SequenceWidth'(AtNotice + 1))
  `JD_STEP_ASSERT(a_ns_in_range,
                  count_q > SequenceWidth'(AtDivStart) |-> new_ns_q < NsWidth'(NsPerSecond))
  `JD_STEP_ASSERT(
      a_remainder_in_range,
      count_q == SequenceWidth'(AtPhase) && interval_q != '0 |-> remainder_q < interval_q)

  `undef JD_STEP_ASSERT

endmodule

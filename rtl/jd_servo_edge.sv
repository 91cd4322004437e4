// Reference edge timestamp

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_servo_edge (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic            [        jd_pkg::SerBins-1:0] word_i,
    input  jd_pkg::tai_t                                  time_i,
    input  logic            [        jd_pkg::NsWidth-1:0] ref_phase_ns_i,
    input  logic            [      jd_pkg::FracWidth-1:0] ref_phase_frac_i,
    input  logic            [        jd_pkg::NsWidth-1:0] interval_i,
    input  jd_pkg::addend_t                               addend_i,
    input  logic            [jd_pkg::ExtLatencyWidth-1:0] des_latency_i,
    input  logic            [                        7:0] glitch_min_i,
    output jd_pkg::tai_t                                  stamp_o,
    output logic            [        jd_pkg::NsWidth-1:0] phase_ns_o,
    output logic            [      jd_pkg::FracWidth-1:0] phase_frac_o,
    output logic                                          stamp_new_o,
    output logic                                          stamp_valid_o,
    output logic                                          glitch_o
);

`ifndef SYNTHESIS
  `define JD_EDGE_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_EDGE_ASSERT(name, prop)
`endif

  import jd_pkg::*;
  import jd_tb_pkg::*;

  localparam int unsigned RunWidth = 9;
  localparam int unsigned StageCount = 6;

  logic [SerBins-1:0] word_q;
  logic last_q;
  logic high_q;
  logic accepted_q;
  logic [RunWidth-1:0] run_q;
  logic slot_busy_q;
  logic slot_accepted_q;
  logic slot_glitch_q;

  logic [SerBins-1:0] rising;
  logic [SerBinWidth-1:0] edge_bin;
  logic [SerBins-1:0] zeros_after;
  logic [3:0] first_zero;
  logic [3:0] lead_ones;
  logic [RunWidth-1:0] needed;
  logic [RunWidth-1:0] run;
  logic seen;
  logic ends;
  logic accept;
  logic glitch;

  logic [StageCount-1:0] stage_q;
  logic [SerBinWidth-1:0] bin_q;
  tai_t snap_q;
  mult_t offset_q;
  span_t offset_ceil_q;
  logic borrow_q;
  logic [31:0] frac_q;
  logic signed [NsWidth+1:0] ns_q;
  tai_t stamp_q;
  logic ready_q;

  tai_t [2:0] time_delay_q;
  logic [2:0][NsWidth-1:0] phase_ns_delay_q;
  logic [2:0][FracWidth-1:0] phase_frac_delay_q;
  logic [NsWidth-1:0] phase_snap_ns_q;
  logic [FracWidth-1:0] phase_snap_frac_q;
  logic phase_borrow_q;
  logic [FracWidth-1:0] phase_frac_q;
  logic signed [NsWidth+1:0] phase_ns_q;
  logic [NsWidth-1:0] phase_wrap_ns_q;
  logic [FracWidth-1:0] phase_wrap_frac_q;

  multiples_t multiples;
  mult_t lead;
  logic unused;

  // Return the index of the lowest set bit, or 8 when none is set
  function automatic logic [3:0] lowest(logic [SerBins-1:0] bits);
    logic [3:0] index;
    index = 4'd8;
    for (int unsigned j = 0; j < SerBins; j++) begin
      if (bits[j] && index == 4'd8) begin
        index = 4'(j);
      end
    end
    return index;
  endfunction

  // Register the word and find its first rising edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_q <= '0;
      last_q <= 1'b0;
    end else begin
      word_q <= word_i;
      last_q <= word_q[SerBins-1];
    end
  end

  assign rising = word_q & ~{word_q[SerBins-2:0], last_q};
  assign edge_bin = SerBinWidth'(lowest(rising));
  assign zeros_after = ~word_q & ~((8'd2 << edge_bin) - 8'd1);
  assign first_zero = lowest(zeros_after);
  assign lead_ones = lowest(~word_q);
  assign needed = (glitch_min_i == '0) ? RunWidth'(1) : RunWidth'(glitch_min_i);

  // Qualify the pulse width across words
  always_comb begin
    seen = 1'b0;
    ends = 1'b0;
    accept = 1'b0;
    glitch = 1'b0;
    run = run_q;
    if (!high_q) begin
      if (rising != '0 && !slot_busy_q) begin
        seen = 1'b1;
        run = RunWidth'(first_zero) - RunWidth'(edge_bin);
        ends = (zeros_after != '0);
        accept = (run >= needed);
        glitch = ends && !accept;
      end
    end else begin
      run = run_q + RunWidth'(lead_ones);
      if (run_q > RunWidth'((1 << RunWidth) - 1 - SerBins)) begin
        run = run_q;
      end
      ends   = (lead_ones != 4'd8);
      accept = !accepted_q && (run >= needed);
      glitch = ends && !accepted_q && !accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_q <= 1'b0;
      accepted_q <= 1'b0;
      run_q <= '0;
    end else if (seen || high_q) begin
      high_q <= !ends;
      accepted_q <= (accepted_q && high_q) || accept;
      run_q <= run;
    end
  end

  // Hold one timestamp slot until it is stored or dropped
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q <= 1'b0;
      slot_accepted_q <= 1'b0;
      slot_glitch_q <= 1'b0;
    end else if (seen) begin
      slot_busy_q <= 1'b1;
      slot_accepted_q <= accept;
      slot_glitch_q <= glitch;
    end else if (ready_q && (slot_accepted_q || slot_glitch_q)) begin
      slot_busy_q <= 1'b0;
      slot_accepted_q <= 1'b0;
      slot_glitch_q <= 1'b0;
    end else begin
      slot_accepted_q <= slot_accepted_q || accept;
      slot_glitch_q   <= slot_glitch_q || glitch;
    end
  end

  jd_tb_multiples u_multiples (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .addend_i(addend_i),
      .multiples_o(multiples)
  );

  jd_tb_scale u_lead (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .addend_i(addend_i),
      .factor_i({1'b0, des_latency_i}),
      .product_o(lead)
  );

  // Delay the time and the phase to the cycle of the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_delay_q <= '0;
      phase_ns_delay_q <= '0;
      phase_frac_delay_q <= '0;
    end else begin
      time_delay_q <= {time_delay_q[1:0], time_i};
      phase_ns_delay_q <= {phase_ns_delay_q[1:0], ref_phase_ns_i};
      phase_frac_delay_q <= {phase_frac_delay_q[1:0], ref_phase_frac_i};
    end
  end

  // Take the time of the word and move it by the input latency
  // The offset is negative when the edge bin lies beyond DES_LATENCY, so it is rounded up as a
  // signed value and the nanoseconds can pass either end of the second.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      bin_q <= '0;
      snap_q <= '0;
      offset_q <= '0;
      offset_ceil_q <= '0;
      borrow_q <= 1'b0;
      frac_q <= '0;
      ns_q <= '0;
      stamp_q <= '0;
      ready_q <= 1'b0;
    end else begin
      stage_q <= {stage_q[StageCount-2:0], seen};
      if (seen) begin
        bin_q <= edge_bin;
      end
      if (stage_q[1]) begin
        snap_q <= time_delay_q[2];
      end
      offset_q <= lead - multiples[bin_q];
      offset_ceil_q <= span_t'($signed({{19{offset_q[MultWidth-1]}}, offset_q + mult_t'(7)}) >>> 3);
      {borrow_q, frac_q} <= {1'b0, snap_q.frac} - {1'b0, offset_ceil_q.frac};
      ns_q <= $signed({2'd0, snap_q.ns}) - offset_ceil_q.ns - $signed({31'd0, borrow_q});
      if (stage_q[StageCount-1]) begin
        if (ns_q < 0) begin
          stamp_q.ns  <= NsWidth'($unsigned(ns_q + 32'sd1_000_000_000));
          stamp_q.sec <= snap_q.sec - 1'b1;
        end else if (ns_q >= 32'sd1_000_000_000) begin
          stamp_q.ns  <= NsWidth'($unsigned(ns_q - 32'sd1_000_000_000));
          stamp_q.sec <= snap_q.sec + 1'b1;
        end else begin
          stamp_q.ns  <= NsWidth'($unsigned(ns_q));
          stamp_q.sec <= snap_q.sec;
        end
        stamp_q.frac <= frac_q;
        ready_q <= 1'b1;
      end else if (slot_accepted_q || slot_glitch_q) begin
        ready_q <= 1'b0;
      end
    end
  end

  // Take the reference phase in the same cycle and correct it alike
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_snap_ns_q <= '0;
      phase_snap_frac_q <= '0;
      phase_borrow_q <= 1'b0;
      phase_frac_q <= '0;
      phase_ns_q <= '0;
      phase_wrap_ns_q <= '0;
      phase_wrap_frac_q <= '0;
    end else begin
      if (stage_q[1]) begin
        phase_snap_ns_q   <= phase_ns_delay_q[2];
        phase_snap_frac_q <= phase_frac_delay_q[2];
      end
      {phase_borrow_q, phase_frac_q} <= {1'b0, phase_snap_frac_q} - {1'b0, offset_ceil_q.frac};
      phase_ns_q <= $signed(
          {2'd0, phase_snap_ns_q}
      ) - offset_ceil_q.ns - $signed(
          {31'd0, phase_borrow_q}
      );
      if (stage_q[StageCount-1]) begin
        if (phase_ns_q < 0) begin
          phase_wrap_ns_q <= NsWidth'($unsigned(phase_ns_q + $signed({2'd0, interval_i})));
        end else if (phase_ns_q >= $signed({2'd0, interval_i})) begin
          phase_wrap_ns_q <= NsWidth'($unsigned(phase_ns_q - $signed({2'd0, interval_i})));
        end else begin
          phase_wrap_ns_q <= NsWidth'($unsigned(phase_ns_q));
        end
        phase_wrap_frac_q <= phase_frac_q;
      end
    end
  end

  // Publish an accepted timestamp and report glitches
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stamp_o <= '0;
      phase_ns_o <= '0;
      phase_frac_o <= '0;
      stamp_new_o <= 1'b0;
      stamp_valid_o <= 1'b0;
      glitch_o <= 1'b0;
    end else begin
      stamp_new_o <= 1'b0;
      glitch_o <= glitch;
      if (ready_q && slot_busy_q && slot_accepted_q) begin
        stamp_o <= stamp_q;
        phase_ns_o <= phase_wrap_ns_q;
        phase_frac_o <= phase_wrap_frac_q;
        stamp_new_o <= 1'b1;
        stamp_valid_o <= 1'b1;
      end
    end
  end

  assign unused = ^{lead[2:0], offset_q[2:0]};

  // Invariants
  `JD_EDGE_ASSERT(a_one_fate, !(accept && glitch))
  `JD_EDGE_ASSERT(a_edge_free_slot, seen |-> !slot_busy_q && stage_q == '0)
  `JD_EDGE_ASSERT(a_publish_once, stamp_new_o |=> !stamp_new_o)

  `undef JD_EDGE_ASSERT

endmodule

// Matched filter

`ifndef SYNTHESIS
`define JD_DC_MF_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_DC_MF_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_dc_mf
  import jd_pkg::*;
  import jd_dc_pkg::*;
#(
    parameter int unsigned Taps = MfTaps
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     valid_i,
    input  hb_cplx_t x_i,
    input  hb_cplx_t y_i,
    input  dc_tag_t  tag_i,
    input  ring_t    ring_i,
    input  coef_wr_t coef_wr_i,
    output dc_bin_t  dc_o,
    output logic     unsettled_o
);

  localparam int unsigned Centre = Taps / 2;
  localparam int unsigned TreeLevels = $clog2(Taps);
  localparam int unsigned MetaDepth = 2 + TreeLevels + 1;
  localparam int unsigned TapBits = $clog2(Taps);
  localparam int unsigned QuotientWidth = MfSumWidth - MfBaseShift;
  localparam int unsigned TapWords = Taps / CoefLanes;
  localparam int unsigned WordBits = $clog2(TapWords);
  localparam int unsigned LaneBits = $clog2(CoefLanes);
  localparam logic signed [IqWidth-1:0] OutMax = {1'b0, {(IqWidth - 1) {1'b1}}};
  localparam logic signed [IqWidth-1:0] OutMin = -OutMax;

  typedef logic signed [CoefWidth-1:0] coef_t;

  // Load at least two words per phase, and no more taps than the memory holds
  if (Taps % CoefLanes != 0 || Taps < 2 * CoefLanes || Taps > MfTaps) begin : g_taps_check
    $error(
        "jd_dc_mf: Taps must be a multiple of %0d from %0d to %0d", CoefLanes, 2 * CoefLanes, MfTaps
    );
  end

  typedef struct packed {
    logic valid;
    dc_tag_t tag;
    logic [MfShiftWidth-1:0] shift;
  } meta_t;

  // Coefficient memory address, zero-extended when the taps are reduced
  typedef struct packed {
    logic set;
    align_t phase;
    logic [WordBits-1:0] word;
  } coef_addr_t;

  hb_cplx_t line_x_q[Taps];
  hb_cplx_t line_y_q[Taps];
  dc_tag_t line_tag_q[Centre+1];

  coef_t active_q[Taps];
  coef_t shadow_q[Taps];
  logic [MfShiftWidth-1:0] active_shift_q;
  logic [MfShiftWidth-1:0] shadow_shift_q;
  logic swap;

  logic compute_x_q;
  logic compute_y_q;
  meta_t meta_q[MetaDepth+1];

  logic signed [MfSumWidth-1:0] sum[2];
  logic [MfShiftWidth-1:0] shift_now;
  logic signed [QuotientWidth-1:0] quotient_q[2];
  logic guard_q[2];
  logic sticky_q[2];
  iq_t result[2];
  cplx_t x_result_q;
  dc_bin_t dc_q;
  bin_t last_bin_q;

  logic [CoefLanes-2:0][CoefWidth-1:0] stage_q;
  logic store_q;
  coef_addr_t store_addr_q;
  logic [CoefWordWidth-1:0] store_data_q;
  logic load_busy_q;
  logic load_set_q;
  align_t load_phase_q;
  logic [WordBits-1:0] load_word_q;
  logic load_read;
  logic read_q;
  logic [WordBits-1:0] read_word_q;
  logic fill_q;
  logic [WordBits-1:0] fill_word_q;
  logic [CoefWordWidth-1:0] fill_data_q;
  logic [CoefWordWidth-1:0] ram_rdata;
  coef_addr_t load_addr;
  logic [CoefAddrWidth-1:0] ram_addr;

  // Shift a new bin-rate sample into the delay line
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      line_x_q[0] <= x_i;
      line_y_q[0] <= y_i;
      for (int tap = 1; tap < Taps; tap++) begin
        line_x_q[tap] <= line_x_q[tap-1];
        line_y_q[tap] <= line_y_q[tap-1];
      end
    end
  end

  // Keep the sideband up to the centre tap, which is the bin being computed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap <= Centre; tap++) begin
        line_tag_q[tap] <= '0;
      end
    end else if (valid_i) begin
      line_tag_q[0] <= tag_i;
      for (int tap = 1; tap <= Centre; tap++) begin
        line_tag_q[tap] <= line_tag_q[tap-1];
      end
    end
  end

  // Switch to the shadow bank as bin 0 reaches the centre tap
  assign swap = valid_i && line_tag_q[Centre-1].side.win && line_tag_q[Centre-1].side.sop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_shift_q <= '0;
      for (int tap = 0; tap < Taps; tap++) begin
        active_q[tap] <= '0;
      end
    end else if (swap) begin
      active_shift_q <= shadow_shift_q;
      active_q <= shadow_q;
    end
  end

  // Compute X in the first cycle after the shift and Y in the second
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compute_x_q <= 1'b0;
      compute_y_q <= 1'b0;
      for (int stage = 0; stage <= MetaDepth; stage++) begin
        meta_q[stage] <= '0;
      end
    end else begin
      compute_x_q <= valid_i;
      compute_y_q <= compute_x_q;
      meta_q[0]   <= '{valid: compute_x_q, tag: line_tag_q[Centre], shift: active_shift_q};
      for (int stage = 1; stage <= MetaDepth; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  for (genvar part = 0; part < 2; part++) begin : g_part
    logic signed [Taps-1:0][MfProductWidth-1:0] products;

    // Multiply every tap, X and Y take turns
    for (genvar tap = 0; tap < Taps; tap++) begin : g_tap
      hb_t operand;

      if (part == 0) begin : g_i
        assign operand = compute_y_q ? line_y_q[tap].i : line_x_q[tap].i;
      end else begin : g_q
        assign operand = compute_y_q ? line_y_q[tap].q : line_x_q[tap].q;
      end

      jd_dc_mul #(
          .AWidth(HbWidth),
          .BWidth(CoefWidth)
      ) u_mul (
          .clk_i(clk_i),
          .a_i  (operand),
          .b_i  (active_q[tap]),
          .p_o  (products[tap])
      );
    end

    jd_dc_tree #(
        .Inputs  (Taps),
        .InWidth (MfProductWidth),
        .OutWidth(MfSumWidth)
    ) u_tree (
        .clk_i(clk_i),
        .in_i (products),
        .sum_o(sum[part])
    );
  end

  // Shift by the pulse's own amount, keeping guard and sticky bits
  assign shift_now = meta_q[MetaDepth-2].valid ? meta_q[MetaDepth-2].shift
                                               : meta_q[MetaDepth-1].shift;

  for (genvar part = 0; part < 2; part++) begin : g_round
    logic [5:0] amount;
    // Keep only the quotient bits, the top bits repeat the sign after a shift of at least 12
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [MfSumWidth-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [MfSumWidth-1:0] below;
    logic signed [QuotientWidth:0] rounded;

    assign amount  = 6'(MfBaseShift) + 6'(shift_now);
    assign shifted = sum[part] >>> amount;
    assign below   = sum[part] & ((MfSumWidth'(1) << amount) - 1'b1);

    always_ff @(posedge clk_i) begin
      quotient_q[part] <= shifted[QuotientWidth-1:0];
      guard_q[part] <= below[amount-1'b1];
      sticky_q[part] <= |(below & ((MfSumWidth'(1) << (amount - 1'b1)) - 1'b1));
    end

    // Round half to even and clamp symmetrically
    assign rounded = (QuotientWidth + 1)'(quotient_q[part])
        + (QuotientWidth + 1)'(guard_q[part] && (sticky_q[part] || quotient_q[part][0]));

    always_comb begin
      if (rounded > (QuotientWidth + 1)'(OutMax)) begin
        result[part] = OutMax;
      end else if (rounded < (QuotientWidth + 1)'(OutMin)) begin
        result[part] = OutMin;
      end else begin
        result[part] = IqWidth'(rounded);
      end
    end
  end

  // Hold the X result until Y is ready, then emit the bin
  always_ff @(posedge clk_i) begin
    if (meta_q[MetaDepth-1].valid) begin
      x_result_q <= '{i: result[0], q: result[1]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_q <= '0;
      last_bin_q <= '0;
    end else begin
      dc_q.hdr.valid <= meta_q[MetaDepth].valid && meta_q[MetaDepth].tag.side.win;
      dc_q.hdr.sop <= meta_q[MetaDepth].tag.side.sop;
      dc_q.hdr.eop <= meta_q[MetaDepth].tag.side.eop;
      dc_q.hdr.ring_idx <= meta_q[MetaDepth].tag.side.ring_idx;
      dc_q.hdr.bin <= meta_q[MetaDepth].tag.side.sop ? '0 : last_bin_q + 1'b1;
      dc_q.ovr <= meta_q[MetaDepth].tag.ovr;
      dc_q.x <= x_result_q;
      dc_q.y <= '{i: result[0], q: result[1]};

      // Blank a bin whose filters still hold samples mixed with an older increment
      if (meta_q[MetaDepth].tag.unsettled) begin
        dc_q.x <= '0;
        dc_q.y <= '0;
      end
      if (meta_q[MetaDepth].valid && meta_q[MetaDepth].tag.side.win) begin
        last_bin_q <= meta_q[MetaDepth].tag.side.sop ? '0 : last_bin_q + 1'b1;
      end
    end
  end

  assign dc_o = dc_q;

  // Stage coefficient writes, a write to lane 3 stores the word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      store_q <= 1'b0;
      store_addr_q <= '0;
      store_data_q <= '0;
    end else begin
      store_q <= 1'b0;
      if (coef_wr_i.valid) begin
        if (coef_wr_i.tap[LaneBits-1:0] == LaneBits'(CoefLanes - 1)) begin
          store_q <= 1'b1;
          store_addr_q <= '{
              set: coef_wr_i.set,
              phase: coef_wr_i.phase,
              word: coef_wr_i.tap[TapBits-1:LaneBits]
          };
          store_data_q <= {coef_wr_i.data, stage_q};
        end else begin
          stage_q[coef_wr_i.tap[LaneBits-1:0]] <= coef_wr_i.data;
        end
      end
    end
  end

  // Read the pulse's phase into the shadow bank, stores go first
  assign load_read = load_busy_q && !store_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_busy_q <= 1'b0;
      load_set_q <= 1'b0;
      load_phase_q <= '0;
      load_word_q <= '0;
      shadow_shift_q <= '0;
    end else begin
      if (valid_i && tag_i.side.win && tag_i.side.sop) begin
        load_busy_q <= 1'b1;
        load_set_q <= ring_i[tag_i.side.ring_idx].cfg.mf_set;
        load_phase_q <= tag_i.side.align;
        load_word_q <= '0;
        shadow_shift_q <= ring_i[tag_i.side.ring_idx].cfg.mf_shift;
      end else if (load_read) begin
        load_word_q <= load_word_q + 1'b1;
        if (load_word_q == WordBits'(TapWords - 1)) begin
          load_busy_q <= 1'b0;
        end
      end
    end
  end

  assign load_addr = '{set: load_set_q, phase: load_phase_q, word: load_word_q};
  assign ram_addr  = CoefAddrWidth'(store_q ? store_addr_q : load_addr);

  jd_ram_sp #(
      .Words(256),
      .Bits (CoefWordWidth)
  ) u_coef_ram (
      .clk_i  (clk_i),
      .ce_i   (store_q || load_read),
      .we_i   (store_q),
      .addr_i (ram_addr),
      .wdata_i(store_data_q),
      .rdata_o(ram_rdata)
  );

  // Register the read data, then fill four taps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_word_q <= '0;
      fill_q <= 1'b0;
      fill_word_q <= '0;
    end else begin
      read_q <= load_read;
      read_word_q <= load_word_q;
      fill_q <= read_q;
      fill_word_q <= read_word_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      fill_data_q <= ram_rdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int tap = 0; tap < Taps; tap++) begin
        shadow_q[tap] <= '0;
      end
    end else if (fill_q) begin
      for (int lane = 0; lane < CoefLanes; lane++) begin
        shadow_q[{fill_word_q, LaneBits'(lane)}] <= fill_data_q[lane*CoefWidth+:CoefWidth];
      end
    end
  end

  // Flag the blanked bins alongside the output
  logic unsettled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unsettled_q <= 1'b0;
    end else begin
      unsettled_q <= meta_q[MetaDepth].valid && meta_q[MetaDepth].tag.side.win
          && meta_q[MetaDepth].tag.unsettled;
    end
  end

  assign unsettled_o = unsettled_q;

  // Assertions
  `JD_DC_MF_ASSERT(no_swap_during_load_a, swap |-> !(load_busy_q || read_q || fill_q))
  `JD_DC_MF_ASSERT(load_idle_at_sop_a,
                   (valid_i && tag_i.side.win && tag_i.side.sop) |-> !load_busy_q)

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_DC_MF_ASSERT

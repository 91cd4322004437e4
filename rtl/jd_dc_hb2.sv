// Second half-band decimator

`ifndef SYNTHESIS
`define JD_DC_HB2_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_DC_HB2_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_dc_hb2
  import jd_pkg::*;
  import jd_dc_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  hb_cplx_t x_i,
    input  hb_cplx_t y_i,
    input  dc_tag_t  tag_i,
    output logic     valid_o,
    output hb_cplx_t x_o,
    output hb_cplx_t y_o,
    output dc_tag_t  tag_o
);

  localparam int unsigned Taps = 4 * Hb2Pairs - 1;
  localparam int unsigned Centre = 2 * Hb2Pairs - 1;
  localparam int unsigned PreWidth = HbWidth + 1;
  localparam int unsigned ProductWidth = PreWidth + HbCoefWidth;
  localparam int unsigned TreeInputs = Hb2Pairs + 1;
  localparam int unsigned TreeLevels = $clog2(TreeInputs);
  localparam int unsigned SumWidth = ProductWidth + TreeLevels;
  localparam int unsigned Latency = 1 + 2 + TreeLevels + 1;

  dc_tag_t tag_q[Centre];
  dc_tag_t slot_tag_q[Latency];

  // Hold off the range checks until the pipeline holds converter data only
`ifndef SYNTHESIS
  logic [6:0] settle_q;
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q  <= '0;
      settled_q <= 1'b0;
    end else if (!settled_q) begin
      settle_q  <= settle_q + 1'b1;
      settled_q <= &settle_q;
    end
  end
`endif

  for (genvar part = 0; part < 4; part++) begin : g_part
    hb_t line[Taps];
    hb_t line_q[1:Taps-1];
    logic signed [PreWidth-1:0] pre_q[Hb2Pairs];
    hb_t centre_q[3];
    logic signed [TreeInputs-1:0][ProductWidth-1:0] terms;
    logic signed [SumWidth-1:0] sum;
    logic signed [SumWidth-1:0] rounded;
    hb_t u_q;

    // Keep the samples, newest first
    hb_cplx_t sample;

    assign sample  = (part < 2) ? x_i : y_i;
    assign line[0] = (part % 2 == 0) ? sample.i : sample.q;
    for (genvar tap = 1; tap < Taps; tap++) begin : g_line
      assign line[tap] = line_q[tap];
    end

    always_ff @(posedge clk_i) begin
      for (int tap = 1; tap < Taps; tap++) begin
        line_q[tap] <= line[tap-1];
      end
    end

    // Add the symmetric pairs
    always_ff @(posedge clk_i) begin
      for (int pair = 1; pair <= Hb2Pairs; pair++) begin
        pre_q[pair-1] <= PreWidth'(line[Centre+1-2*pair]) + PreWidth'(line[Centre-1+2*pair]);
      end
      centre_q[0] <= line[Centre];
      centre_q[1] <= centre_q[0];
      centre_q[2] <= centre_q[1];
    end

    // Weight each pair
    for (genvar pair = 0; pair < Hb2Pairs; pair++) begin : g_pair
      jd_dc_mul #(
          .AWidth(PreWidth),
          .BWidth(HbCoefWidth)
      ) u_mul (
          .clk_i(clk_i),
          .a_i  (pre_q[pair]),
          .b_i  (Hb2Coef[pair]),
          .p_o  (terms[pair])
      );
    end

    // Weight the centre tap by one half
    assign terms[Hb2Pairs] = ProductWidth'(centre_q[2]) <<< (HbShift - 1);

    jd_dc_tree #(
        .Inputs (TreeInputs),
        .InWidth(ProductWidth)
    ) u_tree (
        .clk_i(clk_i),
        .in_i (terms),
        .sum_o(sum)
    );

    // Round half up, the gain bound keeps the result in range
    assign rounded = (sum + (SumWidth'(1) <<< (HbShift - 1))) >>> HbShift;

    always_ff @(posedge clk_i) begin
      u_q <= rounded[HbWidth-1:0];
    end

    `JD_DC_HB2_ASSERT(in_range_a, settled_q |-> rounded == SumWidth'($signed(rounded[HbWidth-1:0])))

    if (part == 0) begin : g_xi
      assign x_o.i = u_q;
    end else if (part == 1) begin : g_xq
      assign x_o.q = u_q;
    end else if (part == 2) begin : g_yi
      assign y_o.i = u_q;
    end else begin : g_yq
      assign y_o.q = u_q;
    end
  end

  // Delay the sideband to the centre, then merge the overrange of the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Centre; stage++) begin
        tag_q[stage] <= '0;
      end
      for (int stage = 0; stage < Latency; stage++) begin
        slot_tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= tag_i;
      for (int stage = 1; stage < Centre; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
      slot_tag_q[0] <= tag_q[Centre-1];
      slot_tag_q[0].ovr <= tag_q[Centre-1].ovr | tag_q[Centre-2].ovr;
      for (int stage = 1; stage < Latency; stage++) begin
        slot_tag_q[stage] <= slot_tag_q[stage-1];
      end
    end
  end

  assign tag_o   = slot_tag_q[Latency-1];
  assign valid_o = tag_o.first;

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_DC_HB2_ASSERT

// First half-band decimator

`ifndef SYNTHESIS
`define JD_DC_HB1_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_DC_HB1_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_dc_hb1
  import jd_pkg::*;
  import jd_dc_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  mix_cplx_t [AdcLanes-1:0] mix_x_i,
    input  mix_cplx_t [AdcLanes-1:0] mix_y_i,
    input  dc_tag_t                  tag_i,
    output hb_cplx_t                 x_o,
    output hb_cplx_t                 y_o,
    output dc_tag_t                  tag_o
);

  localparam int unsigned Taps = 2 * Hb1Pairs;
  localparam int unsigned CentreDelay = Hb1Pairs - 1;
  localparam int unsigned PreWidth = MixWidth + 1;
  localparam int unsigned SumWidth = PreWidth + HbCoefWidth + 3;
  localparam logic signed [SumWidth-1:0] Round = SumWidth'(1) <<< (HbShift - 1);
  localparam int unsigned OutStages = 4;
  localparam int unsigned Latency = CentreDelay + 1 + 2 + OutStages;

  dc_tag_t tag_q[Latency];

  // Hold off the range checks until the pipeline holds converter data only
`ifndef SYNTHESIS
  logic [5:0] settle_q;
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
    mix_t odd[Taps];
    mix_t odd_q[1:Taps-1];
    mix_t even_q[CentreDelay];
    logic signed [Hb1Pairs-1:0][PreWidth-1:0] pre_q;
    mix_t centre_q[2];
    logic signed [SumWidth-1:0] centre;
    logic signed [SumWidth-1:0] sum;
    logic signed [SumWidth-1:0] rounded;
    hb_t out_q[OutStages];

    // Keep the odd samples, newest first, and the even ones up to the centre
    mix_cplx_t [AdcLanes-1:0] mix;

    assign mix = (part < 2) ? mix_x_i : mix_y_i;
    assign odd[0] = (part % 2 == 0) ? mix[1].i : mix[1].q;
    for (genvar tap = 1; tap < Taps; tap++) begin : g_odd
      assign odd[tap] = odd_q[tap];
    end

    always_ff @(posedge clk_i) begin
      for (int tap = 1; tap < Taps; tap++) begin
        odd_q[tap] <= odd[tap-1];
      end
      even_q[0] <= (part % 2 == 0) ? mix[0].i : mix[0].q;
      for (int tap = 1; tap < CentreDelay; tap++) begin
        even_q[tap] <= even_q[tap-1];
      end
    end

    // Add the symmetric pairs
    always_ff @(posedge clk_i) begin
      for (int pair = 1; pair <= Hb1Pairs; pair++) begin
        pre_q[pair-1] <= PreWidth'(odd[Hb1Pairs-pair]) + PreWidth'(odd[Hb1Pairs-1+pair]);
      end
      centre_q[0] <= even_q[CentreDelay-1];
      centre_q[1] <= centre_q[0];
    end

    // Weight the pairs in signed digits and the centre tap by one half
    assign centre = SumWidth'(centre_q[1]) <<< (HbShift - 1);

    jd_dc_csd #(
        .Inputs   (Hb1Pairs),
        .InWidth  (PreWidth),
        .CoefWidth(HbCoefWidth),
        .Coef     (Hb1Coef),
        .OutWidth (SumWidth),
        .Offset   (Round)
    ) u_sum (
        .clk_i  (clk_i),
        .in_i   (pre_q),
        .extra_i(centre),
        .sum_o  (sum)
    );

    // Round half up, the gain bound keeps the result in range
    assign rounded = sum >>> HbShift;

    // Delay the result, because the specification fixes the latency of the filter
    always_ff @(posedge clk_i) begin
      out_q[0] <= rounded[HbWidth-1:0];
      for (int stage = 1; stage < OutStages; stage++) begin
        out_q[stage] <= out_q[stage-1];
      end
    end

    // Assertions
    `JD_DC_HB1_ASSERT(in_range_a, settled_q |-> rounded == SumWidth'($signed(rounded[HbWidth-1:0])))

    if (part == 0) begin : g_xi
      assign x_o.i = out_q[OutStages-1];
    end else if (part == 1) begin : g_xq
      assign x_o.q = out_q[OutStages-1];
    end else if (part == 2) begin : g_yi
      assign y_o.i = out_q[OutStages-1];
    end else begin : g_yq
      assign y_o.q = out_q[OutStages-1];
    end
  end

  // Delay the sideband of the centre sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < Latency; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0] <= tag_i;
      for (int stage = 1; stage < Latency; stage++) begin
        tag_q[stage] <= tag_q[stage-1];
      end
    end
  end

  assign tag_o = tag_q[Latency-1];

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_DC_HB1_ASSERT

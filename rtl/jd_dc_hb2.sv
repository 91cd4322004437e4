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
  localparam int unsigned SumWidth = PreWidth + HbCoefWidth + 4;
  localparam logic signed [SumWidth-1:0] Round = SumWidth'(1) <<< (HbShift - 1);
  localparam int unsigned OutStages = 4;
  localparam int unsigned Latency = 1 + 2 + OutStages + 1;

  dc_tag_t tag_q[Centre];
  dc_tag_t slot_tag_q[Latency];
  logic pick_x;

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

  // Work on X while its centre sample opens a slot and on Y one cycle later
  assign pick_x = tag_q[Centre-1].first;

  for (genvar part = 0; part < 2; part++) begin : g_part
    hb_t x_line[Taps];
    hb_t x_line_q[1:Taps-1];
    hb_t y_line[Taps+1];
    hb_t y_line_q[1:Taps];
    hb_t near[Hb2Pairs];
    hb_t far[Hb2Pairs];
    logic signed [Hb2Pairs-1:0][PreWidth-1:0] pre_q;
    hb_t centre_q[2];
    logic signed [SumWidth-1:0] centre;
    logic signed [SumWidth-1:0] sum;
    logic signed [SumWidth-1:0] rounded;
    hb_t out_q[OutStages];
    hb_t x_q;

    // Keep the samples, newest first, Y one tap longer because it is used a cycle later
    assign x_line[0] = (part == 0) ? x_i.i : x_i.q;
    assign y_line[0] = (part == 0) ? y_i.i : y_i.q;
    for (genvar tap = 1; tap < Taps; tap++) begin : g_x_line
      assign x_line[tap] = x_line_q[tap];
    end
    for (genvar tap = 1; tap <= Taps; tap++) begin : g_y_line
      assign y_line[tap] = y_line_q[tap];
    end

    always_ff @(posedge clk_i) begin
      for (int tap = 1; tap < Taps; tap++) begin
        x_line_q[tap] <= x_line[tap-1];
      end
      for (int tap = 1; tap <= Taps; tap++) begin
        y_line_q[tap] <= y_line[tap-1];
      end
    end

    // Pick the channel for this cycle
    for (genvar pair = 1; pair <= Hb2Pairs; pair++) begin : g_pick
      assign near[pair-1] = pick_x ? x_line[Centre+1-2*pair] : y_line[Centre+2-2*pair];
      assign far[pair-1]  = pick_x ? x_line[Centre-1+2*pair] : y_line[Centre+2*pair];
    end

    // Add the symmetric pairs
    always_ff @(posedge clk_i) begin
      for (int pair = 0; pair < Hb2Pairs; pair++) begin
        pre_q[pair] <= PreWidth'(near[pair]) + PreWidth'(far[pair]);
      end
      centre_q[0] <= pick_x ? x_line[Centre] : y_line[Centre+1];
      centre_q[1] <= centre_q[0];
    end

    // Weight the pairs in signed digits and the centre tap by one half
    assign centre = SumWidth'(centre_q[1]) <<< (HbShift - 1);

    jd_dc_csd #(
        .Inputs   (Hb2Pairs),
        .InWidth  (PreWidth),
        .CoefWidth(HbCoefWidth),
        .Coef     (Hb2Coef),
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

    // Hold the X result for the cycle in which Y leaves the pipeline
    always_ff @(posedge clk_i) begin
      x_q <= out_q[OutStages-1];
    end

    `JD_DC_HB2_ASSERT(in_range_a, settled_q |-> rounded == SumWidth'($signed(rounded[HbWidth-1:0])))

    if (part == 0) begin : g_i
      assign x_o.i = x_q;
      assign y_o.i = out_q[OutStages-1];
    end else begin : g_q
      assign x_o.q = x_q;
      assign y_o.q = out_q[OutStages-1];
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

  // Assertions
  `JD_DC_HB2_ASSERT(channels_alternate_a, settled_q |-> pick_x != $past(pick_x))

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_DC_HB2_ASSERT

// Downconverter

`ifndef SYNTHESIS
`define JD_DC_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_DC_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_downconverter (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  jd_pkg::adc_beat_t                                                adc_i,
    input  jd_pkg::ring_t                                                    ring_i,
    input  jd_pkg::coef_wr_t                                                 coef_wr_i,
    output jd_pkg::dc_bin_t                                                  dc_o,
    output logic                                                             dc_unsettled_o,
    output logic              [jd_pkg::AdcLanes-1:0][jd_pkg::PhaseWidth-1:0] nco_phase_o
);

  import jd_pkg::*;
  import jd_dc_pkg::*;

  mix_cplx_t [AdcLanes-1:0] mix_x;
  mix_cplx_t [AdcLanes-1:0] mix_y;
  dc_tag_t mix_tag;
  hb_cplx_t hb1_x;
  hb_cplx_t hb1_y;
  dc_tag_t hb1_tag;
  logic hb2_valid;
  hb_cplx_t hb2_x;
  hb_cplx_t hb2_y;
  dc_tag_t hb2_tag;
  logic [AdcLanes-1:0][PhaseWidth-1:0] mix_phase;
  logic [AdcLanes-1:0][PhaseWidth-1:0] nco_phase_q;

  // Mix to baseband
  jd_dc_mixer u_mixer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .adc_i  (adc_i),
      .ring_i (ring_i),
      .mix_x_o(mix_x),
      .mix_y_o(mix_y),
      .tag_o  (mix_tag),
      .phase_o(mix_phase)
  );

  // Decimate to one sample per cycle
  jd_dc_hb1 u_hb1 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .mix_x_i(mix_x),
      .mix_y_i(mix_y),
      .tag_i  (mix_tag),
      .x_o    (hb1_x),
      .y_o    (hb1_y),
      .tag_o  (hb1_tag)
  );

  // Decimate to one sample per slot
  jd_dc_hb2 u_hb2 (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .x_i    (hb1_x),
      .y_i    (hb1_y),
      .tag_i  (hb1_tag),
      .valid_o(hb2_valid),
      .x_o    (hb2_x),
      .y_o    (hb2_y),
      .tag_o  (hb2_tag)
  );

  // Filter each bin with the pulse's own coefficients
  jd_dc_mf u_mf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (hb2_valid),
      .x_i        (hb2_x),
      .y_i        (hb2_y),
      .tag_i      (hb2_tag),
      .ring_i     (ring_i),
      .coef_wr_i  (coef_wr_i),
      .dc_o       (dc_o),
      .unsettled_o(dc_unsettled_o)
  );

  // Pass the NCO phases on to the chirp generator, port cycle c leaves in cycle c + 7
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nco_phase_q <= '0;
    end else begin
      nco_phase_q <= mix_phase;
    end
  end

  assign nco_phase_o = nco_phase_q;

  // Track the pulse at the output for the assertions
  logic in_pulse_q;
  logic valid_prev_q;
  bin_t bin_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_pulse_q   <= 1'b0;
      valid_prev_q <= 1'b0;
      bin_prev_q   <= '0;
    end else begin
      valid_prev_q <= dc_o.hdr.valid;
      if (dc_o.hdr.valid) begin
        bin_prev_q <= dc_o.hdr.bin;
        in_pulse_q <= !dc_o.hdr.eop;
      end
    end
  end

  // Assertions
  `JD_DC_ASSERT(valid_spaced_a, dc_o.hdr.valid |-> !valid_prev_q)
  `JD_DC_ASSERT(sop_once_a, (dc_o.hdr.valid && dc_o.hdr.sop) |-> !in_pulse_q)
  `JD_DC_ASSERT(no_bin_outside_window_a, (dc_o.hdr.valid && !dc_o.hdr.sop) |-> in_pulse_q)
  `JD_DC_ASSERT(bins_ascend_a,
                (dc_o.hdr.valid && !dc_o.hdr.sop) |-> dc_o.hdr.bin == bin_prev_q + 1'b1)

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_DC_ASSERT

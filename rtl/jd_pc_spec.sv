// Compressor spectral multiply

`ifndef SYNTHESIS
`define JD_PC_SPEC_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_SPEC_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_spec
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         en_i,
    input  logic                         valid_i,
    input  logic                         first_i,
    input  fwd_word_t                    x_re_i,
    input  fwd_word_t                    x_im_i,
    input  fwd_word_t                    y_re_i,
    input  fwd_word_t                    y_im_i,
    input  block_desc_t                  block_i,
    input  logic                         block_empty_i,
    output logic                         block_pop_o,
    output logic                         h_read_o,
    output logic                         h_set_o,
    output logic        [HAddrWidth-1:0] h_addr_o,
    input  h_coef_t                      coef_i,
    output logic                         valid_o,
    output logic                         first_o,
    output inv_in_t                      x_re_o,
    output inv_in_t                      x_im_o,
    output inv_in_t                      y_re_o,
    output inv_in_t                      y_im_o,
    output logic                         last_read_o,
    output logic                         last_set_o
);

  localparam logic [ElemWidth-1:0] LastElem = ElemWidth'(CompLength - 1);

  typedef struct packed {
    logic valid;
    logic first;
    logic [CompShiftWidth-1:0] shift;
  } spec_meta_t;

  typedef struct packed {
    fwd_word_t x_re;
    fwd_word_t x_im;
    fwd_word_t y_re;
    fwd_word_t y_im;
  } spectrum_t;

  block_desc_t block_q;
  block_desc_t block;
  logic [ElemWidth-1:0] elem_q;
  logic [ElemWidth-1:0] elem;

  spec_meta_t [HReadLatency-1:0] meta_q;
  spectrum_t [HReadLatency-1:0] spectrum_q;
  logic valid_q[ProductLatency];
  logic first_q[ProductLatency];

  // Take the block's settings with its first element
  assign block_pop_o = valid_i && first_i;
  assign block = first_i ? block_i : block_q;
  assign elem = first_i ? '0 : elem_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_q <= '0;
      elem_q  <= LastElem;
    end else if (en_i && valid_i) begin
      block_q <= block;
      elem_q  <= elem;
    end
  end

  // Read H at the element's own address, which holds H(rev(a)) as the engine's order needs
  assign h_read_o = en_i && valid_i;
  assign h_set_o = block.set;
  assign h_addr_o = elem;

  assign last_read_o = en_i && valid_i && (elem == LastElem) && block.last;
  assign last_set_o = block.set;

  // Delay X to meet the registered coefficient
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < HReadLatency; stage++) begin
        meta_q[stage] <= '0;
      end
    end else if (en_i) begin
      meta_q[0] <= '{valid: valid_i, first: valid_i && first_i, shift: block.shift};
      for (int stage = 1; stage < HReadLatency; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (en_i) begin
      spectrum_q[0] <= '{x_re: x_re_i, x_im: x_im_i, y_re: y_re_i, y_im: y_im_i};
      for (int stage = 1; stage < HReadLatency; stage++) begin
        spectrum_q[stage] <= spectrum_q[stage-1];
      end
    end
  end

  // Multiply both channels by the shared coefficient
  jd_pc_product u_product_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .valid_i(meta_q[HReadLatency-1].valid),
      .re_i   (spectrum_q[HReadLatency-1].x_re),
      .im_i   (spectrum_q[HReadLatency-1].x_im),
      .coef_i (coef_i),
      .shift_i(meta_q[HReadLatency-1].shift),
      .re_o   (x_re_o),
      .im_o   (x_im_o)
  );

  jd_pc_product u_product_y (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .valid_i(meta_q[HReadLatency-1].valid),
      .re_i   (spectrum_q[HReadLatency-1].y_re),
      .im_i   (spectrum_q[HReadLatency-1].y_im),
      .coef_i (coef_i),
      .shift_i(meta_q[HReadLatency-1].shift),
      .re_o   (y_re_o),
      .im_o   (y_im_o)
  );

  // Carry valid and first through the product
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < ProductLatency; stage++) begin
        valid_q[stage] <= 1'b0;
        first_q[stage] <= 1'b0;
      end
    end else if (en_i) begin
      valid_q[0] <= meta_q[HReadLatency-1].valid;
      first_q[0] <= meta_q[HReadLatency-1].first;
      for (int stage = 1; stage < ProductLatency; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        first_q[stage] <= first_q[stage-1];
      end
    end
  end

  assign valid_o = valid_q[ProductLatency-1];
  assign first_o = first_q[ProductLatency-1];

  // Assertions
  `JD_PC_SPEC_ASSERT(settings_ready_a, (valid_i && first_i) |-> !block_empty_i)
  `JD_PC_SPEC_ASSERT(first_starts_block_a, (valid_i && first_i) |-> (elem_q == LastElem))
  `JD_PC_SPEC_ASSERT(block_is_contiguous_a, (valid_i && elem != LastElem) |=> valid_i)
  `JD_PC_SPEC_ASSERT(no_input_held_a, !en_i |-> !valid_i)
  `JD_PC_SPEC_ASSERT(held_a, !en_i |=> $stable({block_q, elem_q, meta_q, spectrum_q}))

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_SPEC_ASSERT

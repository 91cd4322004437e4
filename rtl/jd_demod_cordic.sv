// Folded vectoring CORDIC

`ifndef SYNTHESIS
`define JD_DEMOD_CORDIC_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_DEMOD_CORDIC_ASSERT(name, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_demod_cordic #(
    parameter int unsigned Stages = jd_demod_pkg::CordicStages
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  jd_demod_pkg::vector_t vector_i,
    output jd_demod_pkg::vector_t vector_o
);

  import jd_demod_pkg::*;

  vector_t cordic_q[Stages];

  // Two micro-rotations per stage, one per cycle of the bin slot
  for (genvar s = 0; s < Stages; s++) begin : g_stage
    localparam int unsigned First = 2 * s;
    localparam int unsigned Second = 2 * s + 1;

    vector_t feed;
    vector_t source;
    vector_t rotated;
    logic take;
    logic busy;
    cordic_t x_shifted;
    cordic_t y_shifted;
    logic [AngleWidth-1:0] atan;

    if (s == 0) begin : g_first
      assign feed = vector_i;
    end else begin : g_next
      assign feed = cordic_q[s-1];
    end

    always_comb begin
      // Take a finished vector from the previous stage, else finish our own
      take = feed.ctl.valid & feed.done;
      busy = cordic_q[s].ctl.valid & ~cordic_q[s].done;
      source = take ? feed : cordic_q[s];
      x_shifted = take ? (source.x >>> First) : (source.x >>> Second);
      y_shifted = take ? (source.y >>> First) : (source.y >>> Second);
      atan = take ? AtanTable[First] : AtanTable[Second];

      // Rotate toward the positive real axis
      rotated = source;
      if (!source.y[CordicWidth-1]) begin
        rotated.x = source.x + y_shifted;
        rotated.y = source.y - x_shifted;
        rotated.angle = source.angle + atan;
      end else begin
        rotated.x = source.x - y_shifted;
        rotated.y = source.y + x_shifted;
        rotated.angle = source.angle - atan;
      end
      rotated.ctl.valid = take | busy;
      rotated.done = ~take;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cordic_q[s] <= '0;
      end else begin
        cordic_q[s] <= rotated;
      end
    end

    `JD_DEMOD_CORDIC_ASSERT(a_slot_free, !(take && busy))
  end

  assign vector_o = cordic_q[Stages-1];

endmodule
// verilator lint_on SYNCASYNCNET

`undef JD_DEMOD_CORDIC_ASSERT

// Serializer pulse word

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_tb_pulse_word (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           start_i,
    input  logic [jd_pkg::SerBinWidth-1:0] bin_i,
    input  logic [                   15:0] width_i,
    output logic [    jd_pkg::SerBins-1:0] word_o
);

`ifndef SYNTHESIS
  `define JD_PW_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_PW_ASSERT(name, prop)
`endif

  import jd_pkg::*;

  localparam int unsigned LeftWidth = 17;

  logic [LeftWidth-1:0] left_q;
  logic [LeftWidth-1:0] span;
  logic [LeftWidth-1:0] room;
  logic [  SerBins-1:0] word;
  logic [LeftWidth-1:0] left_d;

  // Return ones in bins 0 to count-1, saturated at a full word
  function automatic logic [SerBins-1:0] low_ones(logic [LeftWidth-1:0] count);
    logic [SerBins-1:0] mask;
    for (int unsigned j = 0; j < SerBins; j++) begin
      mask[j] = (count > LeftWidth'(j));
    end
    return mask;
  endfunction

  assign span = {1'b0, width_i};
  assign room = LeftWidth'(SerBins) - LeftWidth'(bin_i);

  // Start a pulse at its bin or continue the one in progress
  // Cut a pulse still in progress one bin short of the new edge, so that the edge always rises.
  // An edge in bin 0 needs the last bin of the previous word, which has already left here.
  always_comb begin
    if (start_i) begin
      word   = low_ones(span + LeftWidth'(bin_i)) & ~low_ones(LeftWidth'(bin_i));
      word   = word | (low_ones(left_q) & (low_ones(LeftWidth'(bin_i)) >> 1));
      left_d = (span > room) ? span - room : '0;
    end else begin
      word   = low_ones(left_q);
      left_d = (left_q > LeftWidth'(SerBins)) ? left_q - LeftWidth'(SerBins) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
      word_o <= '0;
    end else begin
      left_q <= left_d;
      word_o <= word;
    end
  end

  // Invariants
  `JD_PW_ASSERT(a_edge_bin, start_i && width_i != '0 |=> word_o[$past(bin_i)])
  `JD_PW_ASSERT(a_edge_rises, start_i && bin_i != '0 |=> !word_o[$past(bin_i)-1])
  `JD_PW_ASSERT(a_left_bound, left_q <= LeftWidth'(16'hFFFF))

  `undef JD_PW_ASSERT

endmodule

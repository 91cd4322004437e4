// Formal model of fakeram_256x64, first four words

module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  logic [63:0] mem_q[4];

  // Keep four words as flops, so the proof needs no memory theory
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in[1:0]] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in[1:0]];
      end
    end
  end

  // Only the first four words are used at this size
  always_comb begin
    if (ce_in) assert (addr_in < 8'd4);
  end

endmodule

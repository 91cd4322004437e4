// Failed-write map

module jd_stream_fail_map #(
    parameter int unsigned Bursts = 4096,
    localparam int unsigned IndexWidth = $clog2(Bursts)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  set_a_i,
    input  logic [IndexWidth-1:0] set_a_idx_i,
    input  logic                  set_b_i,
    input  logic [IndexWidth-1:0] set_b_idx_i,
    input  logic                  clear_i,
    input  logic [IndexWidth-1:0] clear_idx_i,
    input  logic [IndexWidth-1:0] rd_idx_i,
    output logic                  rd_bit_o
);

  logic [Bursts-1:0] map_q;
  logic [Bursts-1:0] map_d;
  logic [Bursts-1:0] set_mask;
  logic [Bursts-1:0] clear_mask;

  // Decode the update ports, a set wins over a clear of the same bit
  always_comb begin
    set_mask   = '0;
    clear_mask = '0;
    if (set_a_i) begin
      set_mask[set_a_idx_i] = 1'b1;
    end
    if (set_b_i) begin
      set_mask[set_b_idx_i] = 1'b1;
    end
    if (clear_i) begin
      clear_mask[clear_idx_i] = 1'b1;
    end
    map_d = (map_q & ~clear_mask) | set_mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_q <= '0;
    end else begin
      map_q <= map_d;
    end
  end

  // Read by index
  assign rd_bit_o = map_q[rd_idx_i];

endmodule

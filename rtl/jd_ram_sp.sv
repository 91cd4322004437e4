// One-port RAM wrapper

module jd_ram_sp #(
    parameter int unsigned Words = 256,
    parameter int unsigned Bits = 64,
    localparam int unsigned AddrWidth = unsigned'($clog2(Words))
) (
    input  logic                 clk_i,
    input  logic                 ce_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [     Bits-1:0] wdata_i,
    output logic [     Bits-1:0] rdata_o
);

  // Map the shape onto a PDK macro
  if (Words == 256 && Bits == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i),
        .wd_in(wdata_i),
        .rd_out(rdata_o)
    );
  end else if (Words == 256 && Bits == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i),
        .wd_in(wdata_i),
        .rd_out(rdata_o)
    );
  end else if (Words == 256 && Bits == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i),
        .wd_in(wdata_i),
        .rd_out(rdata_o)
    );
  end else if (Words == 2048 && Bits == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk(clk_i),
        .ce_in(ce_i),
        .we_in(we_i),
        .addr_in(addr_i),
        .wd_in(wdata_i),
        .rd_out(rdata_o)
    );
  end else begin : g_flops
    // Keep other shapes in flops with the macros' read timing. These are the small sizes of the
    // formal harnesses, and the flow refuses a flop array over 4,096 bits.
    logic [Bits-1:0] mem_q[Words];
    logic [Bits-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (ce_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_q <= mem_q[addr_i];
        end
      end
    end

    assign rdata_o = rdata_q;
  end

endmodule

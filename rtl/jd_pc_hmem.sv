// Compressor H memory

`ifndef SYNTHESIS
`define JD_PC_HMEM_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_HMEM_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_hmem
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  h_wr_t                    h_wr_i,
    input  logic                     read_en_i,
    input  logic                     read_i,
    input  logic                     read_set_i,
    input  logic    [HAddrWidth-1:0] read_addr_i,
    output h_coef_t                  coef_o
);

  localparam int unsigned MacroWords = 2048;
  localparam int unsigned MacroBits = 39;
  localparam int unsigned MacroAddrWidth = $clog2(MacroWords);

  h_wr_t write_q;
  logic read_set_q;
  logic read_q;
  logic [MacroBits-1:0] rdata[CompSets];
  h_coef_t coef_q;

  // Register the write from the control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= '0;
    end else begin
      write_q <= h_wr_i;
    end
  end

  // One macro per set. A read wins over a write to the same set, which the control never sends.
  for (genvar set = 0; set < CompSets; set++) begin : g_set
    logic reading;
    logic writing;

    assign reading = read_en_i && read_i && (read_set_i == 1'(set));
    assign writing = write_q.valid && (write_q.set == 1'(set)) && !reading;

    jd_ram_sp #(
        .Words(MacroWords),
        .Bits (MacroBits)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (reading || writing),
        .we_i   (writing),
        .addr_i (MacroAddrWidth'(writing ? write_q.addr : read_addr_i)),
        .wdata_i(MacroBits'({write_q.i, write_q.q})),
        .rdata_o(rdata[set])
    );
  end

  // Register the coefficient of the set that was read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_set_q <= 1'b0;
    end else if (read_en_i) begin
      read_q <= read_i;
      read_set_q <= read_set_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_en_i && read_q) begin
      coef_q <= h_coef_t'(rdata[read_set_q][2*HCoefWidth-1:0]);
    end
  end

  assign coef_o = coef_q;

  // Assertions
  `JD_PC_HMEM_ASSERT(write_meets_no_read_a,
                     write_q.valid |-> !(read_i && read_set_i == write_q.set))
  `JD_PC_HMEM_ASSERT(read_held_a, !read_en_i |=> $stable({read_q, read_set_q, coef_q}))

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_HMEM_ASSERT

// FFT feedback delay line

module jd_pc_delay #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,
    // The shift form has no pointer to reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             en_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  localparam int unsigned FlopBits = 4096;

  if (Depth == 0) begin : g_depth_check
    $error("jd_pc_delay: Depth must be at least 1");
  end

  if (Depth <= 2) begin : g_shift
    logic [Width-1:0] line_q[Depth];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        line_q[0] <= data_i;
        for (int k = 1; k < Depth; k++) begin
          line_q[k] <= line_q[k-1];
        end
      end
    end

    assign data_o = line_q[Depth-1];

  end else if (Depth * Width <= FlopBits) begin : g_ring
    // Ring of Depth - 1 words behind an output register
    localparam int unsigned Slots = Depth - 1;
    localparam int unsigned PtrWidth = (Slots > 1) ? $clog2(Slots) : 1;
    localparam logic [PtrWidth-1:0] LastSlot = PtrWidth'(Slots - 1);

    logic [Width-1:0] ring_q[Slots];
    logic [Width-1:0] read_q;
    logic [PtrWidth-1:0] ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ptr_q <= '0;
      end else if (en_i) begin
        ptr_q <= (ptr_q == LastSlot) ? '0 : ptr_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        read_q <= ring_q[ptr_q];
        ring_q[ptr_q] <= data_i;
      end
    end

    assign data_o = read_q;

  end else begin : g_sram
    // Pack two samples per word and alternate reads and writes on the one port. A word is read
    // one cycle before it is written again, and the read data is registered twice, so the line
    // holds 2 * Words + 2 samples plus one or two output registers.
    localparam int unsigned Tail = (Depth % 2 == 1) ? 1 : 2;
    localparam int unsigned Words = (Depth - 2 - Tail) / 2;
    localparam int unsigned MacroBits = (2 * Width <= 64) ? 64 : (2 * Width <= 128) ? 128 : 256;
    localparam int unsigned MacroWords = 256;
    localparam int unsigned AddrWidth = $clog2(MacroWords);
    localparam logic [AddrWidth-1:0] LastWord = AddrWidth'(Words - 1);

    if (2 * Width > 256 || Words > MacroWords || Words < 2) begin : g_shape_check
      $error("jd_pc_delay: no macro holds %0d samples of %0d bits", Depth, Width);
    end

    logic write_q;
    logic [AddrWidth-1:0] addr_q;
    logic [Width-1:0] hold_q;
    logic [MacroBits-1:0] wdata;
    // The macro is wider than a pair of samples
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MacroBits-1:0] rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [2*Width-1:0] word_q;
    logic [Width-1:0] tail_q[Tail];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= 1'b0;
        addr_q  <= '0;
      end else if (en_i) begin
        write_q <= !write_q;
        if (write_q) begin
          addr_q <= (addr_q == LastWord) ? '0 : addr_q + 1'b1;
        end
      end
    end

    // Hold the even sample until its pair arrives
    always_ff @(posedge clk_i) begin
      if (en_i && !write_q) begin
        hold_q <= data_i;
      end
    end

    if (MacroBits == 2 * Width) begin : g_full
      assign wdata = {data_i, hold_q};
    end else begin : g_pad
      assign wdata = {{(MacroBits - 2 * Width) {1'b0}}, data_i, hold_q};
    end

    jd_ram_sp #(
        .Words(MacroWords),
        .Bits (MacroBits)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (en_i),
        .we_i   (write_q),
        .addr_i (addr_q),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );

    // Register the read word in the cycle after the read
    always_ff @(posedge clk_i) begin
      if (en_i && write_q) begin
        word_q <= rdata[2*Width-1:0];
      end
    end

    // Send the older sample first
    always_ff @(posedge clk_i) begin
      if (en_i) begin
        tail_q[0] <= write_q ? word_q[2*Width-1:Width] : word_q[Width-1:0];
        for (int k = 1; k < Tail; k++) begin
          tail_q[k] <= tail_q[k-1];
        end
      end
    end

    assign data_o = tail_q[Tail-1];
  end

endmodule

// VCXO DAC serial port

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_servo_dac (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        write_i,
    input  logic [jd_pkg::DacWidth-1:0] word_i,
    input  logic [                 7:0] divider_i,
    output logic                        sclk_o,
    output logic                        sync_no,
    output logic                        sdin_o,
    output logic                        busy_o
);

`ifndef SYNTHESIS
  `define JD_DAC_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_DAC_ASSERT(name, prop)
`endif

  import jd_pkg::*;

  localparam int unsigned FrameBits = 24;
  localparam int unsigned LastHalf = 2 * FrameBits + 1;

  logic active_q;
  logic [5:0] half_q;
  logic [7:0] tick_q;
  logic [7:0] divider_q;
  logic [FrameBits-1:0] frame_q;
  logic [5:0] next_half;

  assign next_half = half_q + 6'd1;

  // Step through the half periods of the frame
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      half_q <= '0;
      tick_q <= '0;
      divider_q <= '0;
      frame_q <= '0;
      sclk_o <= 1'b0;
      sync_no <= 1'b1;
      sdin_o <= 1'b0;
    end else if (!active_q) begin
      if (write_i) begin
        active_q <= 1'b1;
        half_q <= '0;
        tick_q <= '0;
        divider_q <= divider_i;
        frame_q <= {{(FrameBits - DacWidth) {1'b0}}, word_i};
        sync_no <= 1'b0;
      end
    end else if (tick_q != divider_q) begin
      tick_q <= tick_q + 8'd1;
    end else begin
      tick_q <= '0;
      half_q <= next_half;
      if (half_q == 6'(LastHalf)) begin
        active_q <= 1'b0;
      end else if (next_half == 6'(LastHalf)) begin
        sclk_o  <= 1'b0;
        sync_no <= 1'b1;
        sdin_o  <= 1'b0;
      end else if (next_half[0]) begin
        sclk_o <= 1'b1;
        sdin_o <= frame_q[5'(FrameBits-1)-5'(next_half>>1)];
      end else begin
        sclk_o <= 1'b0;
      end
    end
  end

  assign busy_o = active_q;

  // Invariants
  `JD_DAC_ASSERT(a_clock_in_frame, sclk_o |-> !sync_no && active_q)
  `JD_DAC_ASSERT(a_frame_busy, !sync_no |-> active_q)
  `JD_DAC_ASSERT(a_half_range, active_q |-> half_q <= 6'(LastHalf))

  `undef JD_DAC_ASSERT

endmodule

// Register test, shared bench parts

// Register header, through DPI-C
import "DPI-C" function int jd_reg_count();
import "DPI-C" function string jd_reg_name(input int index);
import "DPI-C" function void jd_reg_info(
  input int index,
  output int unsigned offset,
  output int unsigned mask,
  output int unsigned reset,
  output int access
);
import "DPI-C" function int unsigned jd_reg(input string name);
import "DPI-C" function int unsigned jd_const(input string name);
import "DPI-C" function int jd_lookup_errors();
import "DPI-C" function int jd_doc_check(input string path);

localparam int AccRw = 0;
localparam int AccRo = 1;
localparam int AccW1c = 2;
localparam int AccW1s = 3;
localparam int AccClr = 4;
localparam int AccW = 5;
localparam int AccLive = 6;

// Clock and reset. Reset starts high so that the first reset of a run is a falling edge at time 0, which
// resets the flops before the first clock edge instead of at it.
logic clk = 1'b0;
logic rst_n = 1'b1;
always #1 clk = ~clk;

int errors = 0;
int checks = 0;
event setup_ev;
event access_ev;

// Count cycles against a hang
int unsigned cycle = 0;
int unsigned cycle_limit = 2_000_000;
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > cycle_limit) begin
    $display("TEST FAILED: cycle watchdog at %0d cycles", cycle);
    $finish;
  end
end


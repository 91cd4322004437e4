// FFT engine testbench top

module tb_pc_fft;

  import jd_pc_pkg::*;

  localparam int unsigned Lanes = 4;
  localparam int unsigned ShortLength = 64;

  logic clk = 1'b0;
  logic [Lanes-1:0] done;
  int errors[Lanes];

  // Run the clock
  always #1 clk = ~clk;

  // Both directions at the product length and at the reduced layout's length
  tb_pc_fft_lane #(
      .Name    ("fwd1024"),
      .Length  (jd_pkg::CompLength),
      .Inverse (1'b0),
      .InWidth (FwdInWidth),
      .OutWidth(FwdOutWidth),
      .FracBits(FwdFrac),
      .Latency (FwdLatency),
      .Seed    (1)
  ) u_fwd (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_pc_fft_lane #(
      .Name    ("inv1024"),
      .Length  (jd_pkg::CompLength),
      .Inverse (1'b1),
      .InWidth (InvInWidth),
      .OutWidth(InvOutWidth),
      .FracBits(InvFrac),
      .Latency (InvLatency),
      .Seed    (2)
  ) u_inv (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_pc_fft_lane #(
      .Name    ("fwd64"),
      .Length  (ShortLength),
      .Inverse (1'b0),
      .InWidth (FwdInWidth),
      .OutWidth(FwdOutWidth),
      .FracBits(FwdFrac),
      .Latency (fwd_latency(ShortLength)),
      .Seed    (3)
  ) u_fwd_short (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  tb_pc_fft_lane #(
      .Name    ("inv64"),
      .Length  (ShortLength),
      .Inverse (1'b1),
      .InWidth (InvInWidth),
      .OutWidth(InvOutWidth),
      .FracBits(InvFrac),
      .Latency (inv_latency(ShortLength)),
      .Seed    (4)
  ) u_inv_short (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // Wait for every lane and report
  initial begin
    int total;
    $display("[0] engines: forward latency %0d, inverse latency %0d at %0d, %0d and %0d at %0d",
             FwdLatency, InvLatency, jd_pkg::CompLength, fwd_latency(ShortLength), inv_latency(
             ShortLength), ShortLength);
    wait (&done);
    total = 0;
    foreach (errors[k]) total += errors[k];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule

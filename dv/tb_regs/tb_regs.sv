// Register test at the top level

module tb_regs;
  import jd_pkg::*;

  `include "tb_regs_common.svh"

  // Device under test at the top level
  `include "tb_harness.svh"

  // Tie off the converter, memory, host and reference inputs
  assign adc_x   = '0;
  assign adc_y   = '0;
  assign axi_rsp = '0;
  assign tready  = 1'b1;
  assign pps_ref = '0;

  `include "tb_regs_checks.svh"
  `include "tb_regs_top.svh"

  // Compare the header with the register document
  task automatic check_doc();
    string path;
    int mismatches;
    $display("tb_regs: header against the register document");
    if (!$value$plusargs("regs_doc=%s", path)) begin
      fail("no register document given (+regs_doc)");
      return;
    end
    check_eq("trace magic in the header", jd_const("JD_TRACE_MAGIC"), 32'(TraceMagic));
    check_eq("trace version in the header", jd_const("JD_TRACE_VERSION"), 32'(TraceVersion));
    check_eq("invalid sample code in the header", jd_const("JD_TRACE_INVALID_SAMPLE"),
             32'(unsigned'(InvalidCode)));
    mismatches = jd_doc_check(path);
    checks++;
    if (mismatches < 0) fail($sformatf("register document %s not read", path));
    else if (mismatches > 0) fail($sformatf("%0d header mismatches with %s", mismatches, path));
  endtask

  // Run the test
  initial begin
    int unsigned seed;
    string test;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "top";
    void'($urandom(seed));
    $display("tb_regs: test %s, seed %0d, %0d registers in the header", test, seed, jd_reg_count());
    if (test == "top") begin
      run_top();
      check_doc();
    end else if (test == "apply_lock") begin
      run_apply_lock();
    end else begin
      fail($sformatf("no test named %s", test));
    end
    if (jd_lookup_errors() != 0) fail("header lookups failed");
    $display("tb_regs: %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

// Top-level test sequences

package jd_top_tests_pkg;
  import jd_pkg::*;
  import jd_regs_pkg::*;
  import jd_env_pkg::*;

  class jd_top_tests;
    virtual tb_top_if bus;
    jd_env env;
    int unsigned seed;
    int unsigned ser_latency;
    int unsigned des_latency;
    longint unsigned max_cycles;
    int unsigned failures;
    string test_name;
    int unsigned arm_launch;
    int unsigned arm_trace;
    int unsigned arm_write;

    // Time base reference, in 2^-32 ns
    localparam longint BinTu = 64'd1006632960;
    longint time_ref;
    longint unsigned cycle_ref;
    longint time_t0;
    jd_pulse_cfg period_of[$];

    // Time steps taken since the reference read, by the cycle from which the time base shows them
    longint step_cycle[$];
    longint step_tu[$];

    // Count the records of dropped write bursts, which the memory never logs, instead of failing on them
    bit records_may_drop;
    int unsigned missing_records;

    // Expected content of every pulse modelled since the last arming
    jd_expected model_log[$];
    int unsigned rejected_sets;

    // Interrupts that the errors of the counter test must raise
    localparam int unsigned CounterIrqs[8] = '{IrqLate, IrqSkipped, IrqStale, IrqDropped, IrqRerr, IrqBerr, IrqFade,
                                               IrqOverrange};
    longint launch_core[$];
    string dump_dir;
    longint ref_interval_ns;

    // Rounding of the sample path in 15-bit output LSB, before the NCO table's phase offset
    localparam real SampleTolerance = 2.0;

    // Recovered strain against the injected tone, in rad: 4 mrad on each of the two steps of every pulse, 12 pulses
    localparam real DifferentialTolerance = 0.1;

    // Counters of streamer events that must stay at zero with a memory inside its limits
    localparam logic [11:0] CounterRegs[7] = '{RegCntLate, RegCntSkipped, RegCntStale, RegCntRerrBin, RegCntRerr,
                                               RegCntDropped, RegCntBerr};

    function new(virtual tb_top_if bus);
      this.bus = bus;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
      if (!$value$plusargs("ser_latency=%d", ser_latency)) ser_latency = 11;
      if (!$value$plusargs("des_latency=%d", des_latency)) des_latency = 13;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd3_000_000;
      if (!$value$plusargs("dump_dir=%s", dump_dir)) dump_dir = "";
      if (!$value$plusargs("ref_interval=%d", ref_interval_ns)) ref_interval_ns = 10000;
      $display("tb_top: test %s seed %0d serializer latency %0d deserializer latency %0d", test_name, seed,
               ser_latency, des_latency);
      env = new(seed, ser_latency, des_latency);
      failures = 0;
    endfunction

`include "jd_tb_tasks.svh"
`include "jd_tb_tests.svh"
  endclass
endpackage

// Gauge filter and trace packer test sequences

package jd_gauge_tests_pkg;
  import jd_pkg::*;
  import jd_regs_pkg::*;
  import jd_env_pkg::*;
  import jd_gauge_pkg::*;

  // Keep the sequences in class methods, because Verilator inlines module tasks with timing controls into one
  // coroutine that takes gcc many minutes to compile
  class jd_gauge_tests;
    virtual tb_gauge_if bus;
    jd_env env;
    int unsigned seed;
    int unsigned ser_latency;
    int unsigned des_latency;
    longint unsigned max_cycles;
    int unsigned failures;
    string test_name;
    int unsigned arm_launch;
    string dump_dir;

    // Read snapshot of one burst, taken at its AR handshake
    typedef struct {
      longint unsigned cycle;
      record_t rec[32];
    } read_snap_t;

    read_snap_t reads[longint unsigned][$];
    longint unsigned reads_total;
    int unsigned writes_seen;

    // High-pass state prepared in memory after each write commit
    typedef enum {
      POKE_NONE,
      POKE_SATURATE,
      POKE_IMPULSE
    } poke_e;

    poke_e poke_mode;
    int poke_value[];
    bit poke_done[longint unsigned];
    longint unsigned poke_base;

    // Own carrier source in place of the synthesizer
    jd_tone_source tone;
    bit use_tone;

    // Port cycles that carried a full-scale converter code
    bit full_scale[longint unsigned];

    function new(virtual tb_gauge_if bus);
      this.bus = bus;
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "gauge";
      if (!$value$plusargs("ser_latency=%d", ser_latency)) ser_latency = 11;
      if (!$value$plusargs("des_latency=%d", des_latency)) des_latency = 13;
      if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 64'd3_000_000;
      if (!$value$plusargs("dump_dir=%s", dump_dir)) dump_dir = "";
      $display("tb_gauge: test %s seed %0d", test_name, seed);
      env = new(seed, ser_latency, des_latency);
      tone = new();
      failures = 0;
      poke_mode = POKE_NONE;
      use_tone = 0;
    endfunction

    // Replace the converter codes by the tone and note full-scale cycles
    function void drive_converter();
      if (use_tone)
        for (int lane = 0; lane < AdcLanes; lane++) begin
          logic signed [AdcWidth-1:0] x, y;
          tone.sample(longint'(env.cycle) * SerBins + 4 * lane, x, y);
          env.adc_x[lane] = x;
          env.adc_y[lane] = y;
        end
      for (int lane = 0; lane < AdcLanes; lane++)
        if (env.adc_x[lane] == 14'h2000 || env.adc_x[lane] == 14'h1FFF || env.adc_y[lane] == 14'h2000 ||
            env.adc_y[lane] == 14'h1FFF)
          full_scale[env.cycle] = 1;
    endfunction

`include "tb_gauge_tasks.svh"
`include "tb_gauge_tests.svh"
  endclass
endpackage

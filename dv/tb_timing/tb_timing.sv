// Timing and control testbench

module tb_timing;
  import jd_pkg::*;

  `include "jd_timing_env.svh"

  // Register addresses
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegCmd = 12'h00C;
  localparam logic [11:0] RegStatus = 12'h010;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegApplyStatus = 12'h01C;
  localparam logic [11:0] RegPulseIndexLo = 12'h020;
  localparam logic [11:0] RegPeriodNs = 12'h040;
  localparam logic [11:0] RegPeriodFrac = 12'h044;
  localparam logic [11:0] RegRoundTripNs = 12'h048;
  localparam logic [11:0] RegWinOffset = 12'h04C;
  localparam logic [11:0] RegWinLength = 12'h050;
  localparam logic [11:0] RegStateBaseLo = 12'h054;
  localparam logic [11:0] RegGauge = 12'h068;
  localparam logic [11:0] RegFilter = 12'h06C;
  localparam logic [11:0] RegTraceStart = 12'h070;
  localparam logic [11:0] RegTraceCount = 12'h074;
  localparam logic [11:0] RegTraceStride = 12'h078;
  localparam logic [11:0] RegGateBins = 12'h07C;
  localparam logic [11:0] RegT0SecLo = 12'h080;
  localparam logic [11:0] RegT0SecHi = 12'h084;
  localparam logic [11:0] RegT0Ns = 12'h088;
  localparam logic [11:0] RegTimeSecLo = 12'h0A8;
  localparam logic [11:0] RegTimeSecHi = 12'h0AC;
  localparam logic [11:0] RegTimeNs = 12'h0B0;
  localparam logic [11:0] RegTimeFrac = 12'h0B4;
  localparam logic [11:0] RegStepSecLo = 12'h0B8;
  localparam logic [11:0] RegStepSecHi = 12'h0BC;
  localparam logic [11:0] RegStepNs = 12'h0C0;
  localparam logic [11:0] RegStepFrac = 12'h0C4;
  localparam logic [11:0] RegRefInterval = 12'h0C8;
  localparam logic [11:0] RegPpsWidth = 12'h0CC;
  localparam logic [11:0] RegSerLatency = 12'h0D0;
  localparam logic [11:0] RegDesLatency = 12'h0D4;
  localparam logic [11:0] RegServoCtrl = 12'h100;
  localparam logic [11:0] RegDacWord = 12'h104;
  localparam logic [11:0] RegDacDiv = 12'h108;
  localparam logic [11:0] RegGlitchMin = 12'h10C;
  localparam logic [11:0] RegRefTsSecLo = 12'h128;
  localparam logic [11:0] RegRefTsSecHi = 12'h12C;
  localparam logic [11:0] RegRefTsNs = 12'h130;
  localparam logic [11:0] RegRefTsFrac = 12'h134;
  localparam logic [11:0] RegCntLaunchSkipped = 12'h22C;
  localparam logic [11:0] RegCntLaunched = 12'h230;
  localparam logic [11:0] RegCntGlitch = 12'h238;
  localparam logic [11:0] RegCntWinOverlap = 12'h254;

  // Interrupt bits
  localparam int IrqApplied = 0;
  localparam int IrqRejected = 1;
  localparam int IrqArmRefused = 2;
  localparam int IrqStepDisarm = 3;
  localparam int IrqLaunchSkipped = 12;
  localparam int IrqGlitch = 16;
  localparam int IrqTsNew = 24;
  localparam int IrqWinOverlap = 26;

  localparam tfix_t Addend = tfix_t'(64'h1_E000_0000);
  localparam int MinSpacingSlack = 0;
  localparam int StepCycles = 64;

  logic   clk;

  // Start reset high so that the first reset drops it at time 0 as a falling edge. A reset held low from
  // time 0 has no edge, and the flops keep their random initial values until the first clock edge.
  logic   rst_n = 1'b1;
  longint cycle;

  `include "tb_harness.svh"

  // Host always ready
  assign tready = 1'b1;

  // Converter words
  int adc_mode;
  logic [13:0] ramp_code;
  logic [14:0] prbs_history;
  int inject_errors;
  bit nonzero_input;
  int zero_records;
  logic [127:0] last_trailer;

  jd_time_model time_model;
  jd_ser_decoder launch_dec;
  jd_ser_decoder pps_dec;
  jd_ref_source ref_src;
  jd_dac_decoder dac_dec;
  jd_axi_slave mem;

  int errors;
  int ser_latency;
  longint watchdog_cycles;
  string test_name;

  // Time base output per cycle, recorded while trace_time is set
  bit trace_time;
  tfix_t time_trace[longint];

  // Trace headers: pulse index, time and residual of every frame
  longint header_index[$];
  tfix_t header_time[$];
  int header_residual[$];
  logic [127:0] header_first;

  // Stream frames: beats per frame and bad magic count
  int frame_beats;
  int frames_seen;
  int frame_lengths[$];
  int bad_magic;

  // Generate the clock
  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // Check one condition and count failures
  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR [%0d] %s", cycle, what);
    end
  endfunction

  // Read the time base output of this cycle from inside the block
  function automatic tfix_t core_time();
    return tfix_from(u_dut.tai_time.sec, u_dut.tai_time.ns, u_dut.tai_time.frac);
  endfunction

  // Sample the serial outputs and drive the plant every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      launch_dec.sample(cycle, launch_word);
      pps_dec.sample(cycle, pps_out);
      dac_dec.sample(cycle, dac_sclk, dac_sync_n, dac_sdin);
    end
    if (trace_time) begin
      time_trace[cycle] = core_time();
    end
    if (cycle > watchdog_cycles) begin
      $display("TEST FAILED: cycle watchdog at %0d in %s", cycle, test_name);
      $finish;
    end
  end

  // Drive the reference word for the next cycle
  always @(posedge clk) begin
    if (auto_ref && rst_n) place_boundary_edge();
    if (auto_interval_ns > 0 && rst_n) note_interval_end();
    pps_ref <= ref_src.word(cycle + 1);
  end

  // Reference edges on the block's own interval boundaries, offset by auto_error
  bit auto_ref;
  longint auto_interval_ns;
  int auto_des_latency;
  tfix_t auto_error;
  bit auto_skip[longint];
  longint auto_last_position;
  longint auto_boundaries[$];
  longint auto_positions[$];

  // Interval ends of the block's own time, recorded while an interval is set
  longint auto_ends[$];
  bit auto_past_half;
  bit auto_phase_seen;

  // Place the edge of a boundary that falls in the word of cycle + AutoLead, from the time of this cycle
  localparam int AutoLead = 16;
  function automatic void place_boundary_edge();
    tfix_t now = core_time();
    tfix_t word_time = now + tfix_t'(AutoLead) * time_model.addend;
    tfix_t bin = time_model.bin();
    tfix_t interval = tfix_t'(auto_interval_ns) <<< 32;
    tfix_t low = word_time - tfix_t'(auto_des_latency + 1) * bin;
    tfix_t high = word_time + tfix_t'(7 - auto_des_latency) * bin;
    tfix_t index = (low + 1 - auto_error + interval - 1) / interval;
    tfix_t target = index * interval + auto_error;
    longint position;
    if (target > high) return;
    position = 8 * (cycle + AutoLead) + longint'((target - word_time + bin - 1) / bin) + auto_des_latency;

    // Place one edge per boundary, also when a step moves the time back over it
    if (position <= auto_last_position + auto_interval_ns) return;
    auto_last_position = position;
    if (auto_skip.exists(longint'(index))) return;
    ref_src.add(position, 100);
    auto_boundaries.push_back(longint'(index));
    auto_positions.push_back(position);
  endfunction

  // Record a cycle whose phase in the interval is at least half the interval and was below it a cycle before
  function automatic void note_interval_end();
    tfix_t interval = tfix_t'(auto_interval_ns) <<< 32;
    tfix_t half = tfix_t'(auto_interval_ns / 2) <<< 32;
    tfix_t phase = core_time() % interval;
    bit past = (phase < 0 ? phase + interval : phase) >= half;
    if (past && !auto_past_half && auto_phase_seen) auto_ends.push_back(cycle);
    auto_past_half = past;
    auto_phase_seen = 1;
  endfunction

  // Next PRBS-15 code, bit 13 first
  function automatic logic [13:0] prbs_code();
    logic [13:0] code;
    for (int k = 13; k >= 0; k--) begin
      logic bit_value = prbs_history[13] ^ prbs_history[14];
      prbs_history = {prbs_history[13:0], bit_value};
      code[k] = bit_value;
    end
    return code;
  endfunction

  // Drive the converter: zero, ramp, PRBS or full scale
  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [13:0] code;
      case (adc_mode)
        1: begin
          ramp_code = ramp_code + 14'd1;
          code = ramp_code;
        end
        2: code = prbs_code();
        3: code = 14'h1FFF;
        4, 5: code = 14'd6000;
        default: code = '0;
      endcase
      if (inject_errors > 0 && lane == 1) begin
        code = code ^ 14'h0004;
        inject_errors--;
      end
      adc_x[lane] <= (adc_mode == 5) ? 14'd0 : code;
      adc_y[lane] <= (adc_mode == 3) ? 14'h2000 : (adc_mode == 4) ? 14'd0
          : (adc_mode == 5) ? -14'sd6000 : code;
      if (adc_mode != 0) nonzero_input = 1;
    end
  end

  // Answer the memory port: always ready, fixed read latency, OKAY
  logic [7:0] r_beat;
  always @(posedge clk) begin
    if (!rst_n) begin
      mem.reset();
      axi_rsp.r_valid <= 0;
      axi_rsp.b_valid <= 0;
      r_beat <= 0;
    end else begin
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        mem.ar_queue_cycle.push_back(cycle + mem.read_latency);
        mem.ar_queue_addr.push_back(axi_req.ar.addr);
        mem.note(axi_req.ar.addr);
        mem.reads++;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        mem.note(axi_req.aw.addr);
        mem.writes++;
      end
      if (axi_req.w_valid && axi_rsp.w_ready && axi_req.w.last) mem.b_owed++;

      // Zero input must give records with zero samples
      if (axi_req.w_valid && axi_rsp.w_ready && !nonzero_input) begin
        check(axi_req.w.data[127:68] == '0 && axi_req.w.data[255:196] == '0,
              $sformatf("record samples 0x%h and 0x%h written for a zero input",
                        axi_req.w.data[255:196], axi_req.w.data[127:68]));
        zero_records += 2;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) axi_rsp.b_valid <= 0;
      if ((!axi_rsp.b_valid || axi_req.b_ready) && mem.b_owed > 0) begin
        axi_rsp.b_valid <= 1;
        mem.b_owed--;
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (axi_rsp.r_last) begin
          axi_rsp.r_valid <= 0;
          void'(mem.ar_queue_cycle.pop_front());
          void'(mem.ar_queue_addr.pop_front());
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
          axi_rsp.r_last <= (r_beat + 1 == 15);
        end
      end else if (!axi_rsp.r_valid && mem.ar_queue_cycle.size() > 0
                   && mem.ar_queue_cycle[0] <= cycle) begin
        axi_rsp.r_valid <= 1;
        axi_rsp.r_last <= 0;
        r_beat <= 0;
      end
    end
  end
  assign axi_rsp.aw_ready = 1'b1;
  assign axi_rsp.w_ready = 1'b1;
  assign axi_rsp.ar_ready = 1'b1;
  assign axi_rsp.b_id = '0;
  assign axi_rsp.b_resp = 2'b00;
  assign axi_rsp.r_id = '0;
  assign axi_rsp.r_resp = 2'b00;
  assign axi_rsp.r_data = '0;

  // Count frames on the trace stream
  always @(posedge clk) begin
    if (!rst_n) begin
      frame_beats <= 0;
    end else if (axis.valid) begin
      if (frame_beats == 0 && axis.data[15:0] != 16'hDA5C) bad_magic++;
      if (frame_beats == 0) header_first <= axis.data;
      if (frame_beats == 1) begin
        header_index.push_back(longint'(header_first[79:32]));
        header_time.push_back(tfix_from(header_first[127:80], axis.data[29:0], 32'd0));
        header_residual.push_back(int'(axis.data[45:30]));
      end
      if (axis.last) begin
        last_trailer <= axis.data;
        frame_lengths.push_back(frame_beats + 1);
        frames_seen++;
        frame_beats <= 0;
      end else begin
        frame_beats <= frame_beats + 1;
      end
    end
  end

  // APB access, returns read data and error
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, output longint access_cycle);
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1;
    access_cycle = cycle;
    do @(posedge clk); while (pready !== 1'b1);
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    longint access_cycle;
    apb(1, addr, data, rdata, err, access_cycle);
    check(!err, $sformatf("write 0x%03h answered PSLVERR", addr));
  endtask

  task automatic wr_expect_err(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    longint access_cycle;
    apb(1, addr, data, rdata, err, access_cycle);
    check(err, $sformatf("write 0x%03h expected PSLVERR", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    longint access_cycle;
    apb(0, addr, '0, data, err, access_cycle);
    check(!err, $sformatf("read 0x%03h answered PSLVERR", addr));
  endtask

  // Read the time and calibrate the model on it
  task automatic read_time(output tfix_t value, output longint access_cycle);
    logic [31:0] lo, hi, ns, frac;
    bit err;
    apb(0, RegTimeSecLo, '0, lo, err, access_cycle);
    check(!err, "TIME_SEC_LO read answered PSLVERR");

    // The time is latched in the setup cycle
    access_cycle = access_cycle - 1;
    rd(RegTimeSecHi, hi);
    rd(RegTimeNs, ns);
    rd(RegTimeFrac, frac);
    value = tfix_from({hi[15:0], lo}, ns[29:0], frac);
  endtask

  task automatic calibrate();
    tfix_t value;
    longint access_cycle;
    read_time(value, access_cycle);
    time_model.calibrate(access_cycle, value);
  endtask

  task automatic wait_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  task automatic clear_irq();
    wr(RegIrqStatus, 32'hFFFF_FFFF);
  endtask

  task automatic irq_bit(input int index, output bit value);
    logic [31:0] status;
    rd(RegIrqStatus, status);
    value = status[index];
  endtask

  // Configure a small window so that the sample path stays light
  task automatic set_config(longint period_ns, logic [31:0] period_frac, int length, int gate_bins,
                            logic [31:0] state_base);
    wr(RegPeriodNs, 32'(period_ns));
    wr(RegPeriodFrac, period_frac);
    wr(RegWinOffset, 0);
    wr(RegWinLength, length);
    wr(RegStateBaseLo, state_base);
    wr(RegTraceStart, 0);
    wr(RegTraceCount, length);
    wr(RegTraceStride, 1);
    wr(RegGateBins, gate_bins);
  endtask

  // Arm with t0 a given delay after the current time, in whole ns
  task automatic arm_after(input longint delay_ns, output tfix_t t0);
    tfix_t now;
    tfix_t t0_ns;
    longint access_cycle;
    read_time(now, access_cycle);
    time_model.calibrate(access_cycle, now);
    t0_ns = (now >>> 32) + delay_ns;
    t0 = t0_ns <<< 32;
    wr(RegT0SecLo, 32'(t0_ns / 64'd1_000_000_000));
    wr(RegT0SecHi, 32'((t0_ns / 64'd1_000_000_000) >> 32));
    wr(RegT0Ns, 32'(t0_ns % 64'd1_000_000_000));
    wr(RegCmd, 32'h2);
    wait_cycles(30);
    begin
      logic [31:0] status;
      rd(RegStatus, status);
      check(status[2], "ARM not accepted");
    end
  endtask

  // Pin time of a decoded edge
  function automatic tfix_t pin_time(longint edge_cycle, int edge_bin, int latency);
    return time_model.at(edge_cycle) + tfix_t'(edge_bin + latency) * time_model.bin();
  endfunction

  // Check every launch against a grid of one period from t0, return the grid indices
  task automatic check_launch_grid(tfix_t t0, tfix_t period, int first, int expected_gate,
                                   output int indices[$]);
    indices.delete();
    for (int e = first; e < launch_dec.rise_cycle.size(); e++) begin
      tfix_t pin = pin_time(launch_dec.rise_cycle[e], launch_dec.rise_bin[e], ser_latency);
      tfix_t offset = pin - t0;
      longint k = longint'((offset + period - 1) / period);
      tfix_t grid = t0 + tfix_t'(k) * period;
      tfix_t early = grid - pin;
      check(early >= 0 && early < time_model.bin() + 1,
            $sformatf("launch %0d at %s is %s before grid point %0d", e, tfix_str(pin),
                      tfix_str(early), k));
      if (e < launch_dec.width_bins.size()) begin
        check(launch_dec.width_bins[e] == expected_gate,
              $sformatf("launch %0d gate %0d bins, expected %0d", e, launch_dec.width_bins[e],
                        expected_gate));
      end
      indices.push_back(int'(k));
    end
  endtask

  // Reset the block and the plant
  task automatic reset_block();
    rst_n = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1;
    launch_dec.clear();
    pps_dec.clear();
    wait_cycles(100);
  endtask

  `include "jd_timing_lead_tests.svh"
  `include "jd_timing_tests.svh"
  `include "jd_timing_servo_tests.svh"
  `include "jd_timing_addend_tests.svh"
  `include "jd_timing_interval_tests.svh"

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    bad_magic = 0;
    frames_seen = 0;
    watchdog_cycles = 3_000_000;
    ser_latency = 5;
    adc_mode = 0;
    ramp_code = 14'h1234;
    prbs_history = 15'h4A5D;
    inject_errors = 0;
    trace_time = 0;
    auto_ref = 0;
    auto_error = 0;
    auto_des_latency = 0;
    auto_last_position = -1;
    auto_interval_ns = 0;
    auto_phase_seen = 0;
    addend_trace = 0;
    nonzero_input = 0;
    zero_records = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "launch_grid";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    time_model = new(Addend);
    launch_dec = new("launch");
    pps_dec = new("pps");
    ref_src = new(7);
    dac_dec = new();
    mem = new(400);
    $display("tb_timing: test %s seed %0d", test_name, seed);
    reset_block();
    run_test(test_name);
    if (errors == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule

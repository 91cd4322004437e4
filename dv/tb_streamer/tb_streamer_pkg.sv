// State streamer testbench classes

package tb_streamer_pkg;

  import jd_pkg::*;

  localparam int GaugeDelay = 40;
  localparam int MaxReads = 32;
  localparam int MaxWrites = 32;
  localparam int WriteBufferBursts = 16;
  localparam int BurstBeats = 16;
  localparam int BurstBytes = 512;
  localparam int MapBits = 4096;
  localparam int RingLead = 32;
  localparam int PrefetchSlots = 32;
  localparam int MaxErrorPrints = 40;

  // Let a failing run go on through a pulse of 1,024 bins with three errors in every bin
  localparam int MaxErrors = 5000;

  // Held pulse and drain timing of the re-enable runs
  localparam int HeldPulse = 3;
  localparam int ShortDrain = 32;
  localparam int WindowRiseBin = 1040;
  localparam int RewriteDelay = 8;

  // Hold the ARM back this many cycles after the held pulse's bin 0 request, well past its last write
  localparam int ArmDelay = 2000;

  // Cycles of 1.875 ns in a time given in ns
  function automatic longint ns_to_cycles(longint ns);
    return (ns * 8 + 14) / 15;
  endfunction

  // Deterministic generator, xorshift64*
  class streamer_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function longint range(longint low, longint high);
      return low + longint'(next64() % longint'(high - low + 1));
    endfunction

    function bit chance(int unsigned per_mille);
      return (next64() % 1000) < per_mille;
    endfunction
  endclass

  // Mix bits for record payloads and unwritten memory
  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] x;
    x = value ^ 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 27)) * 64'h94D0_49BB_1331_11EB;
    return x ^ (x >> 31);
  endfunction

  // Record that the gauge side writes for bin b of the pulse with sequence number seq
  function automatic logic [127:0] make_record(int seq, int bin);
    logic [63:0] h;
    logic [63:0] g;
    h = mix64({32'(seq), 32'(bin)});
    g = mix64(h);
    return {15'(seq), 15'(bin), {2'(bin >> 15), h[12:0]}, h[27:13], h[59:28], g[29:0],
            4'(seq), g[31:30]};
  endfunction

  function automatic logic [3:0] record_tag(logic [127:0] record);
    return record[5:2];
  endfunction

  // Unwritten memory holds arbitrary records
  function automatic logic [127:0] garbage_record(longint index, int salt);
    logic [63:0] h;
    h = mix64(64'(index) ^ 64'(salt));
    return {h, mix64(h)};
  endfunction

  // One pulse as the demodulator side will drive it
  class pulse_plan;
    int index;
    int seq;
    int length;
    logic [AxiAddrWidth-13:0] base;
    bit reinit;
    longint start;
    longint ring_write;
    int ring_idx;
    int period_cycles;
    longint req_start = -1;
    int bins_asked;
    bit phantom;
    bit refused;
    int counts[rec_status_e];
    int first_burst[rec_status_e];
    int answered[rec_status_e];
    int stale_strobes;
    int tag_matches;
    int reused_records;

    function longint burst_addr(int burst);
      return (longint'(base) << 12) + longint'(burst) * BurstBytes;
    endfunction

    function int bursts();
      return length / RecordsPerBurst;
    endfunction
  endclass

  typedef enum int {
    ATT_ACCEPTED,
    ATT_AMBIGUOUS,
    ATT_DROPPED,
    ATT_DISCARDED
  } attempt_state_e;

  // One write attempt, made at a burst's first record
  class write_attempt;
    int order;
    int pulse;
    int seq;
    int burst;
    longint addr;
    longint first_cycle;
    longint last_record_cycle = -1;
    attempt_state_e state;
    longint aw_raise = -1;
    longint last_w = -1;
    longint b_cycle = -1;
    int w_beats;
  endclass

  // One read burst as seen at the port
  class read_info;
    int pulse;
    int burst;
    longint addr;
    longint ar_raise;
    bit map_bit;
    int beats;
    longint beat_cycle[BurstBeats];
    logic [1:0] beat_resp[BurstBeats];
    logic [AxiDataWidth-1:0] beat_data[BurstBeats];
    bit any_error;

    function new();
      foreach (beat_cycle[i]) beat_cycle[i] = -1;
    endfunction
  endclass

  // Memory side jobs
  class mem_read_job;
    longint addr;
    longint due;
    int beat;
    longint beat_due[BurstBeats];

    function new();
      foreach (beat_due[i]) beat_due[i] = -1;
    endfunction
  endclass

  class mem_write_job;
    longint addr;
    int beats;
    logic [AxiDataWidth-1:0] data[BurstBeats];
    bit has_aw;
    longint due;
  endclass

  // Settings of the memory model for one test
  class mem_settings;
    longint lat_min = ns_to_cycles(200);
    longint lat_max = ns_to_cycles(1500);
    int wstall_per_mille = 300;
    int arready_per_mille = 950;
    int rgap_per_mille = 20;
    int b_delay_min = 2;
    int b_delay_max = 30;
    int rerr_per_mille = 0;
    int berr_per_mille = 0;
    int exokay_per_mille = 0;
    bit w_first = 0;
    bit just_in_time = 0;
    bit hold_b = 0;

    // Directed windows, [start, end) in cycles
    longint lat_burst_start[$];
    longint lat_burst_end[$];
    longint lat_burst_value[$];
    longint wstall_start[$];
    longint wstall_end[$];
    longint awstall_start[$];
    longint awstall_end[$];

    // Write errors on one burst until a cycle
    longint berr_addr = -1;
    longint berr_from = 0;
    longint berr_until = -1;

    // Write errors on every B presented in a window, [start, end) in cycles
    longint berr_start[$];
    longint berr_end[$];
  endclass

  // AXI4 subordinate with storage
  class axi_memory;
    virtual tb_streamer_if vif;
    streamer_rng rng;
    mem_settings cfg;
    logic [127:0] store[longint];
    int garbage_salt;
    int garbage_tag = -1;

    mem_read_job reads[$];
    mem_write_job writes[$];
    longint b_hold[$];
    mem_write_job early_w[$];
    mem_write_job b_queue[$];

    // Values driven in the current cycle
    bit ar_ready;
    bit aw_ready;
    bit w_ready;
    bit r_valid;
    logic [AxiDataWidth-1:0] r_data;
    logic [1:0] r_resp;
    bit r_last;
    bit b_valid;
    logic [1:0] b_resp;

    function new(virtual tb_streamer_if vif, streamer_rng rng, mem_settings cfg);
      this.vif = vif;
      this.rng = rng;
      this.cfg = cfg;
      garbage_salt = int'(rng.next64());
    endfunction

    function logic [127:0] read_record(longint index);
      logic [127:0] record;
      if (store.exists(index)) return store[index];
      record = garbage_record(index, garbage_salt);
      if (garbage_tag >= 0) record[5:2] = 4'(garbage_tag);
      return record;
    endfunction

    function bit in_window(longint now, ref longint starts[$], ref longint ends[$]);
      foreach (starts[i]) if (now >= starts[i] && now < ends[i]) return 1;
      return 0;
    endfunction

    function longint read_latency(longint now);
      foreach (cfg.lat_burst_start[i]) begin
        if (now >= cfg.lat_burst_start[i] && now < cfg.lat_burst_end[i]) return cfg.lat_burst_value[i];
      end
      return rng.range(cfg.lat_min, cfg.lat_max);
    endfunction

    // Drop every transaction in flight, as a reset of the partner does
    function void reset();
      reads.delete();
      writes.delete();
      b_hold.delete();
      early_w.delete();
      b_queue.delete();
      r_valid = 0;
      b_valid = 0;
    endfunction

    // Choose this cycle's ready and response values
    function void drive(longint now);
      ar_ready = rng.chance(cfg.arready_per_mille);
      w_ready = !in_window(now, cfg.wstall_start, cfg.wstall_end) && !rng.chance(cfg.wstall_per_mille);
      aw_ready = !in_window(now, cfg.awstall_start, cfg.awstall_end);
      if (cfg.w_first) aw_ready = aw_ready && early_w.size() > 0 && early_w[0].beats == BurstBeats;

      // Present the next read beat once its burst is due
      if (!r_valid && reads.size() > 0 && now >= reads[0].due && now >= reads[0].beat_due[reads[0].beat]
          && !rng.chance(cfg.rgap_per_mille)) begin
        longint index;
        index = (reads[0].addr >> 4) + 2 * reads[0].beat;
        r_valid = 1;
        r_data = {read_record(index + 1), read_record(index)};
        r_resp = rng.chance(cfg.exokay_per_mille) ? 2'b01 : 2'b00;
        if (cfg.rerr_per_mille > 0 && rng.chance(cfg.rerr_per_mille)) r_resp = rng.chance(500) ? 2'b10 : 2'b11;
        r_last = reads[0].beat == BurstBeats - 1;
      end

      // Present the next write response and commit its data on OKAY
      if (!b_valid && b_queue.size() > 0 && now >= b_queue[0].due) begin
        mem_write_job job;
        job = b_queue[0];
        b_valid = 1;
        b_resp = rng.chance(cfg.exokay_per_mille) ? 2'b01 : 2'b00;
        if (job.addr == cfg.berr_addr && now >= cfg.berr_from && now < cfg.berr_until) begin
          b_resp = 2'b10;
        end
        if (in_window(now, cfg.berr_start, cfg.berr_end)) b_resp = 2'b10;
        if (cfg.berr_per_mille > 0 && rng.chance(cfg.berr_per_mille)) b_resp = rng.chance(500) ? 2'b10 : 2'b11;
        if (!b_resp[1]) begin
          for (int beat = 0; beat < BurstBeats; beat++) begin
            store[(job.addr >> 4) + 2 * beat] = job.data[beat][127:0];
            store[(job.addr >> 4) + 2 * beat + 1] = job.data[beat][255:128];
          end
        end
      end
    endfunction

    // Act on the handshakes of this cycle
    function void update(longint now, axi_req_t req);
      if (req.ar_valid && ar_ready) begin
        mem_read_job job;
        job = new();
        job.addr = longint'(req.ar.addr);
        job.due = now + read_latency(now);
        if (reads.size() > 0 && job.due < reads[$].due) job.due = reads[$].due;
        reads.push_back(job);
      end
      if (r_valid && req.r_ready) begin
        r_valid = 0;
        reads[0].beat++;
        if (reads[0].beat == BurstBeats) void'(reads.pop_front());
      end

      if (req.aw_valid && aw_ready) begin
        mem_write_job job;
        if (early_w.size() > 0) job = early_w.pop_front();
        else job = new();
        job.addr = longint'(req.aw.addr);
        job.has_aw = 1;
        writes.push_back(job);
        if (job.beats == BurstBeats) finish_write(now);
      end
      if (req.w_valid && w_ready) begin
        mem_write_job job;
        job = null;
        foreach (writes[i]) if (job == null && writes[i].beats < BurstBeats) job = writes[i];
        if (job == null) begin
          foreach (early_w[i]) if (job == null && early_w[i].beats < BurstBeats) job = early_w[i];
        end
        if (job == null) begin
          job = new();
          early_w.push_back(job);
        end
        job.data[job.beats] = req.w.data;
        job.beats++;
        if (job.has_aw && job.beats == BurstBeats) finish_write(now);
      end

      if (b_valid && req.b_ready) begin
        b_valid = 0;
        void'(b_queue.pop_front());
      end
    endfunction

    // Move complete writes, in order, to the response queue
    function void finish_write(longint now);
      while (writes.size() > 0 && writes[0].beats == BurstBeats) begin
        mem_write_job job;
        job = writes.pop_front();
        job.due = now + rng.range(cfg.b_delay_min, cfg.b_delay_max);
        if (b_hold.size() > 0) begin
          longint hold;
          hold = b_hold.pop_front();
          if (hold > job.due) job.due = hold;
        end
        b_queue.push_back(job);
      end
    endfunction

    function void apply(ref axi_rsp_t rsp);
      rsp = '0;
      rsp.ar_ready = ar_ready;
      rsp.aw_ready = aw_ready;
      rsp.w_ready = w_ready;
      rsp.r_valid = r_valid;
      if (r_valid) begin
        rsp.r_data = r_data;
        rsp.r_resp = r_resp;
        rsp.r_last = r_last;
      end
      rsp.b_valid = b_valid;
      if (b_valid) rsp.b_resp = b_resp;
    endfunction
  endclass

  // Test environment: demodulator and gauge drivers, port checker and scoreboard
  class streamer_env;
    virtual tb_streamer_if vif;
    streamer_rng rng;
    mem_settings mcfg;
    axi_memory mem;
    string test;
    int seed;
    longint now;
    int errors;
    longint watchdog;

    // Plan and demodulator side
    pulse_plan pulses[$];
    int req_pulse;
    int req_bin;
    longint epoch;

    // Gauge side
    int wr_pulse[$];
    int wr_bin[$];
    longint wr_due[$];

    // Enable history
    bit enable;
    bit enable_hist[64];
    longint enable_fall = -1;

    // Read tracking
    int rd_pulse;
    int rd_burst;
    read_info reads[longint];
    read_info ar_order[$];
    int reads_open;
    longint rerr_expect[$];

    // Write tracking
    write_attempt attempts[$];
    write_attempt attempt_of[longint];
    write_attempt open_attempt;
    int aw_ptr;
    int unresolved;
    write_attempt aw_order[$];
    write_attempt w_order[$];
    write_attempt b_order[$];
    write_attempt held[$];
    int writes_open;
    int w_bursts_started;
    int aw_raised;
    bit ar_open;
    bit aw_open;
    bit w_waiting;
    int w_beat;
    longint berr_expect[$];
    bit fw_map[MapBits];
    int last_drop_order[MapBits];

    // Response checks
    int exp_pulse[$];
    int exp_bin[$];
    longint exp_due[$];
    int drops_expected;
    int drops_seen;
    int counts[rec_status_e];

    bit restarted;
    bit trace_drops;
    bit demod_in_drain;

    // Re-enable runs
    longint drain_start = -1;
    longint drain_end = -1;
    longint idle_cycle = -1;
    longint rewrite_cycle = -1;
    int reads_open_at_drain;
    int held_index = HeldPulse;
    logic [AxiAddrWidth-13:0] arm_base;

    // Bursts read since the last write attempt to the same address
    bit read_unwritten[longint];
    int ars_raised;
    int seq_base = 100;

    // Boundary cases reached
    int ar_at_next;
    int reads_peak;
    int writes_peak;
    int ar_at_request;
    int ar_before_hit;
    int ar_before_stale;
    int beat_same_cycle;
    int beat_cycle_before;

    function new(virtual tb_streamer_if vif);
      this.vif = vif;
    endfunction

    function void fail(string msg);
      errors++;
      if (errors <= MaxErrorPrints) $display("ERROR at cycle %0d: %s", now, msg);
    endfunction

    function bit enable_at(longint cycle);
      if (now - cycle >= 64 || cycle > now) return 0;
      return enable_hist[cycle % 64];
    endfunction

    function longint key(int pulse, int burst);
      return (longint'(pulse) << 16) | longint'(burst);
    endfunction

    // Add a pulse after the last one; geometry changes make it reinitialized
    function pulse_plan add_pulse(int length, longint period, logic [AxiAddrWidth-13:0] base, bit reinit);
      pulse_plan p;
      p = new();
      p.index = pulses.size();
      p.seq = seq_base + p.index;
      p.length = length;
      p.base = base;
      p.period_cycles = int'(period);
      p.ring_idx = p.index % RingDepth;
      if (pulses.size() == 0) begin
        p.start = 200;
        p.reinit = 1;
        p.ring_write = 100;
      end else begin
        pulse_plan last;
        last = pulses[$];
        p.start = last.start + last.period_cycles;
        p.reinit = reinit || last.length != length || last.base != base;
        p.ring_write = last.start - RingLead;
      end
      pulses.push_back(p);
      return p;
    endfunction

    function ring_entry_t entry_of(pulse_plan p);
      ring_entry_t e;
      e = '0;
      e.valid = 1;
      e.reinit = p.reinit;
      e.seq = 16'(p.seq);
      e.cfg.period_ns = 24'((longint'(p.period_cycles) * 15) / 8);
      e.cfg.win_offset = 22'd64;
      e.cfg.win_length = len_t'(p.length);
      e.cfg.state_base = p.base;
      e.cfg.gauge = 9'd1;
      e.cfg.trace_count = len_t'(p.length);
      e.cfg.trace_stride = 1;
      return e;
    endfunction

    // Build the plan and the memory settings of one test
    function void setup();
      longint p10 = ns_to_cycles(10_000);
      logic [AxiAddrWidth-13:0] area[4];
      area[0] = 28'h0000_100;
      area[1] = 28'h0000_800;
      area[2] = 28'hABC_0000;
      area[3] = 28'h0123_400;
      mcfg = new();
      case (test)
        "order": begin
          int length;
          int area_now;
          area_now = 0;
          length = 256;
          for (int n = 0; n < 40; n++) begin
            longint period;
            if (n > 0 && rng.chance(250)) begin
              int pick;
              pick = int'(rng.range(0, 99));
              if (pick < 70) length = 32 * int'(rng.range(1, 80));
              else if (pick < 90) length = 32 * int'(rng.range(81, 1024));
              else if (pick < 97) length = 32 * int'(rng.range(1025, 4096));
              else length = MaxBins;
              if (rng.chance(300)) area_now = int'(rng.range(0, 3));
            end
            period = 2 * longint'(length) + 200 + rng.range(0, 3000);
            if (period < p10) period = p10 + rng.range(0, 400);
            void'(add_pulse(length, period, area[area_now], n > 0 && rng.chance(60)));
          end
        end
        "latency_burst": begin
          for (int n = 0; n < 6; n++) void'(add_pulse(16384, 2 * 16384 + 4000, area[1], 0));
          mcfg.lat_burst_start.push_back(pulses[2].start + 8000);
          mcfg.lat_burst_end.push_back(pulses[2].start + 9000);
          mcfg.lat_burst_value.push_back(ns_to_cycles(6000));
        end
        "dr3_slverr": begin
          // Let the 16-bit sequence number wrap during the errors
          seq_base = 65_520;
          for (int n = 0; n < 46; n++) void'(add_pulse(512, p10, area[0], 0));
          mcfg.berr_addr = pulses[1].burst_addr(3);
          mcfg.berr_from = pulses[1].start;
          mcfg.berr_until = pulses[41].start;
        end
        "dr3_awready": begin
          for (int n = 0; n < 30; n++) void'(add_pulse(512, p10, area[0], 0));
          mcfg.awstall_start.push_back(pulses[2].start);
          mcfg.awstall_end.push_back(pulses[2].start + 20 * p10);
        end
        "dr12_1us", "dr12_3us": begin
          longint run;
          run = ns_to_cycles(test == "dr12_1us" ? 1000 : 3000);
          for (int n = 0; n < 4; n++) void'(add_pulse(32768, 2 * 32768 + 2000, area[1], 0));
          for (longint c = pulses[0].start + 5000; c < pulses[3].start + 60000; c += 6 * run) begin
            mcfg.wstall_start.push_back(c);
            mcfg.wstall_end.push_back(c + run);
          end
        end
        "superseded", "superseded_aw": begin
          for (int n = 0; n < 20; n++) void'(add_pulse(512, p10, area[0], 0));
          // End the stall just after pulse 16 has made its burst 0 attempt, about 160 us in
          if (test == "superseded") begin
            mcfg.wstall_start.push_back(pulses[0].start);
            mcfg.wstall_end.push_back(pulses[16].start + 200);
          end else begin
            mcfg.awstall_start.push_back(pulses[0].start);
            mcfg.awstall_end.push_back(pulses[16].start + 200);
          end
        end
        "rerr": begin
          for (int n = 0; n < 16; n++) void'(add_pulse(2048, p10, area[2], 0));
          mcfg.rerr_per_mille = 3;
        end
        "reinit": begin
          int area_now;
          area_now = 0;
          for (int n = 0; n < 30; n++) begin
            if (rng.chance(200)) area_now = int'(rng.range(0, 3));
            void'(add_pulse(1024, p10, area[area_now], n > 0 && rng.chance(150)));
          end
        end
        "drain", "reset_mid", "reset_noreinit": begin
          for (int n = 0; n < 7; n++) void'(add_pulse(8192, 2 * 8192 + 3000, area[3], 0));
        end
        "stress": begin
          int length;
          int area_now;
          length = 1024;
          area_now = 0;
          for (int n = 0; n < 60; n++) begin
            longint period;
            if (n > 0 && rng.chance(100)) begin
              length = 32 * int'(rng.range(1, 128));
              if (rng.chance(300)) area_now = int'(rng.range(0, 3));
            end
            period = 2 * longint'(length) + 200 + rng.range(0, 2000);
            if (period < p10) period = p10 + rng.range(0, 400);
            void'(add_pulse(length, period, area[area_now], n > 0 && rng.chance(40)));
          end
          mcfg.lat_max = ns_to_cycles(3000);
          mcfg.arready_per_mille = 700;
          mcfg.rgap_per_mille = 100;
          mcfg.wstall_per_mille = 400;
          mcfg.b_delay_max = 400;
          mcfg.rerr_per_mille = 4;
          mcfg.berr_per_mille = 10;
          mcfg.exokay_per_mille = 100;
          for (int i = 0; i < 6; i++) begin
            longint c;
            c = rng.range(pulses[1].start, pulses[$].start);
            mcfg.lat_burst_start.push_back(c);
            mcfg.lat_burst_end.push_back(c + 1000);
            mcfg.lat_burst_value.push_back(ns_to_cycles(5000));
            c = rng.range(pulses[1].start, pulses[$].start);
            mcfg.wstall_start.push_back(c);
            mcfg.wstall_end.push_back(c + rng.range(100, 2500));
            c = rng.range(pulses[1].start, pulses[$].start);
            mcfg.awstall_start.push_back(c);
            mcfg.awstall_end.push_back(c + rng.range(100, 2500));
          end
        end
        "drain_sweep": begin
          for (int n = 0; n < 70; n++) void'(add_pulse(1024, p10, area[0], 0));
        end
        "edge_ar": begin
          for (int n = 0; n < 8; n++) void'(add_pulse(1024, p10, area[0], 0));
          mcfg.hold_b = 1;
        end
        "map_deadline": begin
          // Hold each B until near the next pulse's first request of its burst, answer reads in
          // one cycle with each beat at its bin's request, and fail every write of odd pulses so
          // the map bit of a burst changes from pulse to pulse
          for (int n = 0; n < 14; n++) void'(add_pulse(1024, p10, area[0], 0));
          mcfg.hold_b = 1;
          mcfg.just_in_time = 1;
          mcfg.rgap_per_mille = 0;
          mcfg.arready_per_mille = 1000;
          mcfg.lat_min = 1;
          mcfg.lat_max = 1;
          for (int n = 1; n + 2 < pulses.size(); n += 2) begin
            mcfg.berr_start.push_back(pulses[n + 1].start - 32);
            mcfg.berr_end.push_back(pulses[n + 2].start - 32);
          end
        end
        "edge_rbeat": begin
          for (int n = 0; n < 6; n++) void'(add_pulse(2048, p10, area[0], 0));
          mcfg.just_in_time = 1;
          mcfg.rgap_per_mille = 0;
        end
        "throughput": begin
          for (int n = 0; n < 5; n++) void'(add_pulse(MaxBins, ns_to_cycles(500_000), area[1], 0));
        end
        "wfirst": begin
          for (int n = 0; n < 10; n++) void'(add_pulse(2048, p10, area[0], 0));
          mcfg.w_first = 1;
        end
        "raw_garbage": begin
          for (int n = 0; n < 4; n++) void'(add_pulse(4096, 2 * 4096 + 4000, area[0], 0));
          mcfg.b_delay_min = 1500;
          mcfg.b_delay_max = 2500;
        end
        "reenable_ahead", "reenable_reinit": begin
          for (int n = 0; n < 8; n++) void'(add_pulse(256, p10, area[0], 0));
        end
        "reenable_short": begin
          for (int n = 0; n < 8; n++) void'(add_pulse(256, p10, area[0], 0));
          mcfg.lat_min = ns_to_cycles(1200);
          mcfg.lat_max = ns_to_cycles(1500);
        end
        "reenable_reinit_partial": begin
          for (int n = 0; n < 8; n++) void'(add_pulse(1024, p10, area[0], 0));
        end
        "reenable_partial": begin
          for (int n = 0; n < 7; n++) void'(add_pulse(2048, 2 * 2048 + 3000, area[3], 0));
          mcfg.lat_min = ns_to_cycles(1200);
          mcfg.lat_max = ns_to_cycles(1500);
        end
        "reenable_window": begin
          // The held pulse's window opens while enable is still low
          for (int n = 0; n < 7; n++) void'(add_pulse(2048, 2 * 2048 + 3000, area[3], 0));
          demod_in_drain = 1;
        end
        "reenable_refused", "reenable_reinit_early": begin
          // Plan every pulse at the pre-drain area, which the ARM later moves from the held pulse's successor on
          for (int n = 0; n < 10; n++) begin
            void'(add_pulse(256, p10, area[0], test == "reenable_reinit_early" && n == held_index));
          end
          arm_base = area[1];
          launch_held();
          if (test == "reenable_refused") pulses[held_index + 1].refused = 1;

          // Keep every read slower than RingLead cycles, so a read that waits for the pulse's own launch is late
          mcfg.lat_min = ns_to_cycles(200);
          mcfg.lat_max = ns_to_cycles(1500);
        end
        "reenable_refused_tag": begin
          // Use 32 bursts, so that the pulse after the refused one, read from its own bin 0, gets records in time
          for (int n = 0; n < 10; n++) void'(add_pulse(1024, p10, area[0], 0));
          arm_base = area[1];
          launch_held();
          pulses[held_index + 1].refused = 1;
        end
        "reenable_refused_tag_reuse": begin
          // Write the ARM's area with the pulse 16 below the refused one, then move to another area until the drain
          held_index = 15;
          void'(add_pulse(1024, p10, area[1], 0));
          for (int n = 1; n < held_index + 7; n++) void'(add_pulse(1024, p10, area[0], 0));
          arm_base = area[1];
          launch_held();
          pulses[held_index + 1].refused = 1;
        end
        default: fail($sformatf("unknown test %s", test));
      endcase
      if (held_launched()) launch_held();
    endfunction

    // Tell whether the run's held pulse is launched before the drain, so that the ARM reinitializes the
    // pulse after it, rather than the held pulse itself
    function bit held_launched();
      return test inside {"reenable_ahead", "reenable_partial", "reenable_short", "reenable_window"};
    endfunction

    // Tell whether the run's first launch after the ARM is refused
    function bit refused_run();
      return test inside {"reenable_refused", "reenable_refused_tag", "reenable_refused_tag_reuse"};
    endfunction

    // Launch the held pulse when the window before it closes, the latest that the control allows,
    // so that the entry after it is in the ring before the drain, as the launch writes it
    function void launch_held();
      pulse_plan prev;
      pulse_plan next;
      longint launch;
      prev = pulses[held_index - 1];
      next = pulses[held_index + 1];
      launch = prev.start + 2 * longint'(prev.length);
      if (launch < next.ring_write) next.ring_write = launch;
    endfunction

    // The control always writes the next entry, so plan one pulse that is never asked for
    function void add_phantom();
      pulse_plan last;
      pulse_plan p;
      last = pulses[$];
      p = add_pulse(last.length, last.period_cycles, last.base, 0);
      p.phantom = 1;
    endfunction

    // Hold each beat until its bin is asked for: even beats arrive in that very cycle, odd beats one earlier
    function void time_beats(mem_read_job job, read_info info);
      pulse_plan p;
      p = pulses[info.pulse];
      for (int beat = 0; beat < BurstBeats; beat++) begin
        int bin;
        bin = info.burst * RecordsPerBurst + 2 * beat;
        job.beat_due[beat] = p.start + 2 * longint'(bin) - longint'(beat % 2);
      end
    endfunction

    // Release the B of burst k near the next pulse's request for bin 32k, swept over 32 cycles
    function longint b_release(write_attempt a);
      if (a.pulse + 1 >= pulses.size() || a.pulse < 1) return -1;
      return pulses[a.pulse + 1].start + 2 * longint'(a.burst) * RecordsPerBurst + (a.burst % 32) - 24;
    endfunction

    // Directed actions of the drain and reset tests
    function void hooks();
      if (test == "drain" && pulses.size() > 3) begin
        if (now == pulses[2].start + 9000) begin
          $display("cycle %0d: clearing enable in pulse 2", now);
          enable = 0;
        end
      end
      if (test == "drain_sweep" && enable && req_pulse >= 2 && req_pulse % 2 == 0
          && req_bin == 256 + (req_pulse / 2) % 32) begin
        $display("cycle %0d: clearing enable at pulse %0d bin %0d", now, req_pulse, req_bin);
        enable = 0;
      end
      if (test == "stress" && enable && (req_pulse == 20 || req_pulse == 40)
          && req_bin == pulses[req_pulse].length / 2) begin
        $display("cycle %0d: clearing enable in pulse %0d", now, req_pulse);
        enable = 0;
      end
      if (test.len() > 8 && test.substr(0, 8) == "reenable_") reenable_hooks();
    endfunction

    // Tell whether every write attempt of a pulse is resolved
    function bit pulse_writes_resolved(int pulse);
      int made;
      foreach (attempts[i]) begin
        if (attempts[i].pulse != pulse) continue;
        made++;
        if (attempts[i].state == ATT_AMBIGUOUS) return 0;
        if (attempts[i].state == ATT_ACCEPTED && attempts[i].b_cycle < 0) return 0;
      end
      return made == pulses[pulse].bursts();
    endfunction

    // Clear enable while the held pulse is launched but not yet asked for, and set it again
    function void reenable_hooks();
      pulse_plan held;
      pulse_plan prev;
      bit go;
      held = pulses[held_index];
      prev = pulses[held_index - 1];

      // Start the drain once the chosen part of the read-ahead is issued
      if (drain_start < 0) begin
        case (test)
          "reenable_ahead", "reenable_reinit": go = reads.exists(key(held_index, held.bursts() - 1));
          "reenable_partial", "reenable_window": begin
            go = reads.exists(key(held_index, PrefetchSlots - 1)) && pulse_writes_resolved(held_index - 1);
          end
          "reenable_reinit_partial": begin
            go = req_pulse == held_index - 1 && req_bin == prev.length / 4 + 1;
          end
          "reenable_short": begin
            go = attempt_of.exists(key(held_index - 1, prev.bursts() - 1))
                && attempt_of[key(held_index - 1, prev.bursts() - 1)].b_cycle >= 0;
          end
          "reenable_refused", "reenable_refused_tag", "reenable_refused_tag_reuse": begin
            go = reads.exists(key(held_index, held.bursts() - 1)) && now > pulses[held_index + 1].ring_write;
          end
          "reenable_reinit_early": begin
            go = now > pulses[held_index + 1].ring_write && pulse_writes_resolved(held_index - 1);
          end
          default: go = 0;
        endcase
        if (go) begin
          enable = 0;
          drain_start = now;
          reads_open_at_drain = reads_open;
          $display("cycle %0d: clearing enable, pulse %0d launched with %0d of its %0d bursts read, %0d reads open",
                   now, held_index, reads_of(held_index, now), held.bursts(), reads_open);
        end
        return;
      end
      if (drain_end >= 0) return;

      if (vif.idle && idle_cycle < 0) begin
        idle_cycle = now;
        $display("cycle %0d: idle after the drain", now);
        check_drained();
      end

      // Set enable again, before the held pulse's window or inside it
      case (test)
        "reenable_short": go = now == drain_start + ShortDrain;
        "reenable_window": go = held.req_start >= 0 && now == held.start + 2 * longint'(WindowRiseBin);
        default: go = idle_cycle >= 0;
      endcase
      if (!go) return;
      if (test == "reenable_reinit") reinit_held();
      enable = 1;
      drain_end = now;
      $display("cycle %0d: setting enable, %0d reads open, %0d bins of pulse %0d asked", now, reads_open,
               held.bins_asked, held_index);
    endfunction

    // Rewrite the held pulse's entry as reinitialized, as the ARM after a drain does
    function void reinit_held();
      epoch = now + 1;
      rewrite_cycle = now;
      restart_plan(held_index, pulses[held_index].start, 0);
      $display("cycle %0d: pulse %0d is now reinitialized", now, held_index);
    endfunction

    // Rewrite the entry after the held pulse as reinitialized, as the ARM after a drain does to the
    // pulse that the drain left unlaunched
    function void reinit_after_held();
      pulse_plan next;
      next = pulses[held_index + 1];
      rewrite_cycle = now;
      next.reinit = 1;
      if (next.ring_write < 0 || next.ring_write <= now) vif.ring[next.ring_idx] = entry_of(next);
      $display("cycle %0d: pulse %0d is now reinitialized", now, held_index + 1);
    endfunction

    // Rewrite only the entry after the held pulse as reinitialized at the new area, as the ARM does;
    // its successor keeps its planned write at that pulse's launch
    function void arm_after_held();
      pulse_plan next;
      next = pulses[held_index + 1];
      rewrite_cycle = now;
      next.reinit = 1;
      for (int i = next.index; i < pulses.size(); i++) pulses[i].base = arm_base;
      vif.ring[next.ring_idx] = entry_of(next);
      $display("cycle %0d: pulse %0d is now reinitialized at area %h, pulse %0d entry due at cycle %0d", now,
               next.index, arm_base, next.index + 1, pulses[next.index + 1].ring_write);
    endfunction

    // Count the reads of a pulse raised up to a cycle
    function int reads_of(int pulse, longint cycle);
      int count;
      foreach (reads[k]) if (reads[k].pulse == pulse && reads[k].ar_raise <= cycle) count++;
      return count;
    endfunction

    // ---------------------------------------------------------------
    // Port checker
    // ---------------------------------------------------------------

    function void check_ax(axi_ax_t ax, string name);
      if (ax.id != 0) fail($sformatf("%s id %0d", name, ax.id));
      if (ax.len != 8'd15 || ax.size != 3'd5 || ax.burst != 2'd1) begin
        fail($sformatf("%s shape len %0d size %0d burst %0d", name, ax.len, ax.size, ax.burst));
      end
      if (ax.lock != 0 || ax.cache != 4'b0011 || ax.prot != 0 || ax.qos != 0) begin
        fail($sformatf("%s attributes lock %0d cache %0d prot %0d qos %0d", name, ax.lock, ax.cache,
                       ax.prot, ax.qos));
      end
      if (ax.addr[8:0] != 0) fail($sformatf("%s address %h not 512-byte aligned", name, ax.addr));
    endfunction

    function bit pulse_known(int index, longint cycle);
      pulse_plan p;
      p = pulses[index];
      if (index > 0 && pulses[index-1].req_start >= epoch && pulses[index-1].req_start < cycle) return 1;
      return p.req_start >= epoch && p.req_start < cycle;
    endfunction

    function bit burst_passed(pulse_plan p, int burst, longint cycle);
      longint first;
      if (p.req_start < epoch || p.bins_asked <= burst * RecordsPerBurst) return 0;
      first = p.req_start + 2 * longint'(burst) * RecordsPerBurst;
      return first + 1 < cycle;
    endfunction

    function void resolve_prefix();
      while (unresolved < attempts.size()) begin
        write_attempt a;
        a = attempts[unresolved];
        if (a.state == ATT_ACCEPTED && a.b_cycle < 0) break;
        if (a.state == ATT_AMBIGUOUS) break;
        unresolved++;
      end
    endfunction

    function void mark_dropped(write_attempt a, attempt_state_e state);
      if (trace_drops) begin
        $display("cycle %0d: expect drop of pulse %0d burst %0d (%s, was %s, first record %0d)", now,
                 a.pulse, a.burst, state.name(), a.state.name(), a.first_cycle);
      end
      a.state = state;
      drops_expected++;
      fw_map[a.burst] = 1;
      if (a.order > last_drop_order[a.burst]) last_drop_order[a.burst] = a.order;
      foreach (held[i]) if (held[i] == a) begin
        held.delete(i);
        break;
      end
    endfunction

    // A new ARVALID: find its burst, check the interlock and sample the map
    function void on_ar_raise(axi_ax_t ar);
      read_info info;
      write_attempt prior;
      pulse_plan p;
      check_ax(ar, "AR");
      if (!enable_at(now - 1)) fail("ARVALID rose after a cycle with enable low");
      if (reads_open >= MaxReads) fail("more than 32 reads outstanding");

      forever begin
        if (rd_pulse >= pulses.size()) begin
          fail($sformatf("AR %h beyond the last pulse", ar.addr));
          return;
        end
        p = pulses[rd_pulse];
        if (!pulse_known(rd_pulse, now)) begin
          fail($sformatf("AR %h for pulse %0d before its ring entry is known", ar.addr, rd_pulse));
          return;
        end
        if (p.reinit || rd_burst >= p.bursts()) begin
          rd_pulse++;
          rd_burst = 0;
          continue;
        end
        if (burst_passed(p, rd_burst, now)) begin
          rd_burst++;
          continue;
        end
        break;
      end

      if (longint'(ar.addr) != p.burst_addr(rd_burst)) begin
        fail($sformatf("AR %h out of order or outside the area, expected pulse %0d burst %0d at %h",
                       ar.addr, rd_pulse, rd_burst, p.burst_addr(rd_burst)));
      end

      // A burst is read again only after a pulse has made its write attempt to it
      if (read_unwritten.exists(longint'(ar.addr))) begin
        fail($sformatf("AR %h repeats a read with no write attempt to its burst since", ar.addr));
      end
      read_unwritten[longint'(ar.addr)] = 1;
      ars_raised++;
      if (reads.exists(key(rd_pulse, rd_burst))) fail($sformatf("pulse %0d burst %0d read twice", rd_pulse, rd_burst));

      // Read-after-write interlock; a predecessor cut short by a reset made no attempt to wait for
      if (!attempt_of.exists(key(rd_pulse - 1, rd_burst))) begin
        if (rd_pulse == 0 || pulses[rd_pulse - 1].req_start >= epoch) begin
          fail($sformatf("AR for pulse %0d burst %0d before the previous pulse's write attempt",
                         rd_pulse, rd_burst));
        end
      end else begin
        prior = attempt_of[key(rd_pulse - 1, rd_burst)];
        for (int i = unresolved; i <= prior.order; i++) begin
          if (attempts[i].state == ATT_AMBIGUOUS) mark_dropped(attempts[i], ATT_DROPPED);
        end
        resolve_prefix();
        if (unresolved <= prior.order) begin
          fail($sformatf("AR for pulse %0d burst %0d before write attempt %0d (pulse %0d burst %0d) resolved",
                         rd_pulse, rd_burst, attempts[unresolved].order, attempts[unresolved].pulse,
                         attempts[unresolved].burst));
        end
      end

      info = new();
      info.pulse = rd_pulse;
      info.burst = rd_burst;
      info.addr = longint'(ar.addr);
      info.ar_raise = now;
      info.map_bit = fw_map[rd_burst];
      reads[key(rd_pulse, rd_burst)] = info;
      ar_order.push_back(info);
      reads_open++;
      if (reads_open > reads_peak) reads_peak = reads_open;
      rd_burst++;
    endfunction

    function void on_r_beat(axi_rsp_t rsp);
      read_info info;
      if (ar_order.size() == 0) begin
        fail("R beat with no read outstanding");
        return;
      end
      info = ar_order[0];
      info.beat_cycle[info.beats] = now;
      info.beat_resp[info.beats] = rsp.r_resp;
      info.beat_data[info.beats] = rsp.r_data;
      if (rsp.r_resp[1]) info.any_error = 1;
      info.beats++;
      if (info.beats == BurstBeats) begin
        void'(ar_order.pop_front());
        reads_open--;
        if (info.any_error) rerr_expect.push_back(now + 1);
      end
    endfunction

    // A new AWVALID: it must belong to the oldest accepted attempt
    function void on_aw_raise(axi_ax_t aw);
      write_attempt a;
      check_ax(aw, "AW");
      if (!enable_at(now - 1)) fail("AWVALID rose after a cycle with enable low");
      a = null;
      while (aw_ptr < attempts.size()) begin
        write_attempt c;
        c = attempts[aw_ptr];
        aw_ptr++;
        if (c.state == ATT_AMBIGUOUS) begin
          if (c.addr == longint'(aw.addr)) begin
            c.state = ATT_ACCEPTED;
            a = c;
            break;
          end
          mark_dropped(c, ATT_DROPPED);
          continue;
        end
        if (c.state == ATT_ACCEPTED) begin
          a = c;
          break;
        end
      end
      if (a == null) begin
        fail($sformatf("AW %h with no accepted write attempt", aw.addr));
        return;
      end
      if (a.addr != longint'(aw.addr)) begin
        fail($sformatf("AW %h out of order, expected pulse %0d burst %0d at %h", aw.addr, a.pulse,
                       a.burst, a.addr));
      end
      if (a.last_record_cycle < 0 || a.last_record_cycle >= now) begin
        fail($sformatf("AW for pulse %0d burst %0d before its last record", a.pulse, a.burst));
      end
      a.aw_raise = now;
      if (mcfg.hold_b) mem.b_hold.push_back(b_release(a));
      aw_order.push_back(a);
      w_order.push_back(a);
      aw_raised++;
    endfunction

    function void on_w_beat(axi_w_t w);
      write_attempt a;
      logic [AxiDataWidth-1:0] expected;
      int bin;
      if (w_order.size() == 0) begin
        fail("W beat with no AW");
        return;
      end
      a = w_order[0];
      bin = a.burst * RecordsPerBurst + 2 * a.w_beats;
      expected = {make_record(a.seq, bin + 1), make_record(a.seq, bin)};
      if (w.data != expected) begin
        fail($sformatf("W data of pulse %0d burst %0d beat %0d differs from the records sent", a.pulse,
                       a.burst, a.w_beats));
      end
      if (w.strb != '1) fail("WSTRB not all ones");
      if (w.last != (a.w_beats == BurstBeats - 1)) fail($sformatf("WLAST on beat %0d", a.w_beats));
      a.w_beats++;
      if (a.w_beats == BurstBeats) begin
        a.last_w = now;
        void'(w_order.pop_front());
      end
    endfunction

    function void on_b(axi_rsp_t rsp);
      write_attempt a;
      if (b_order.size() == 0) begin
        fail("B with no write outstanding");
        return;
      end
      a = b_order.pop_front();
      if (a.last_w < 0 || a.last_w >= now) begin
        fail($sformatf("B of pulse %0d burst %0d before its last W beat", a.pulse, a.burst));
      end
      a.b_cycle = now;
      writes_open--;
      if (rsp.b_resp[1]) begin
        fw_map[a.burst] = 1;
        berr_expect.push_back(now + 1);
      end else if (last_drop_order[a.burst] <= a.order) begin
        fw_map[a.burst] = 0;
      end
      resolve_prefix();
    endfunction

    // Watch the manager port for one cycle
    function void check_port(axi_req_t req, axi_rsp_t rsp);
      int aw_before;

      // New requests, before this cycle's responses can affect them
      aw_before = aw_raised;
      if (req.ar_valid && !ar_open) begin
        on_ar_raise(req.ar);
        ar_open = 1;
      end
      if (req.aw_valid && !aw_open) begin
        on_aw_raise(req.aw);
        aw_open = 1;
      end

      // W may rise only after its AW rose in an earlier cycle
      if (req.w_valid && !w_waiting && w_beat == 0) begin
        w_bursts_started++;
        if (w_bursts_started > aw_before) fail("WVALID rose before its AWVALID");
      end
      w_waiting = req.w_valid && !rsp.w_ready;

      if (req.ar_valid && rsp.ar_ready) ar_open = 0;
      if (req.aw_valid && rsp.aw_ready) begin
        aw_open = 0;
        if (aw_order.size() > 0) begin
          write_attempt a;
          a = aw_order.pop_front();
          b_order.push_back(a);
          writes_open++;
          if (writes_open > writes_peak) writes_peak = writes_open;
          if (writes_open > MaxWrites) fail("more than 32 writes outstanding");
        end
      end
      if (req.w_valid && rsp.w_ready) begin
        w_beat = req.w.last ? 0 : w_beat + 1;
        on_w_beat(req.w);
      end
      if (rsp.r_valid && req.r_ready) on_r_beat(rsp);
      if (rsp.b_valid && req.b_ready) on_b(rsp);
    endfunction

    // ---------------------------------------------------------------
    // Gauge side and write attempts
    // ---------------------------------------------------------------

    function void start_attempt(pulse_plan p, int bin);
      write_attempt a;
      int held_strict;
      int held_loose;
      a = new();
      a.order = attempts.size();
      a.pulse = p.index;
      a.seq = p.seq;
      a.burst = bin / RecordsPerBurst;
      a.addr = p.burst_addr(a.burst);
      a.first_cycle = now;

      // Count bursts holding buffer space; one freed in this very cycle is ambiguous
      while (held.size() > 0 && held[0].last_w >= 0 && held[0].last_w < now) void'(held.pop_front());
      held_strict = 0;
      held_loose = 0;
      foreach (held[i]) begin
        if (held[i].state == ATT_DISCARDED || held[i].state == ATT_DROPPED) continue;
        if (held[i].last_w >= 0 && held[i].last_w < now) continue;
        held_strict++;
        if (held[i].last_w < 0) held_loose++;
      end

      attempts.push_back(a);
      attempt_of[key(a.pulse, a.burst)] = a;
      read_unwritten.delete(a.addr);
      if (!enable) mark_dropped(a, ATT_DROPPED);
      else if (held_loose >= WriteBufferBursts) mark_dropped(a, ATT_DROPPED);
      else if (held_strict >= WriteBufferBursts) a.state = ATT_AMBIGUOUS;
      else a.state = ATT_ACCEPTED;
      if (a.state == ATT_ACCEPTED || a.state == ATT_AMBIGUOUS) held.push_back(a);
      open_attempt = a;
    endfunction

    function rec_wr_t gauge_drive();
      rec_wr_t wr;
      pulse_plan p;
      int bin;
      wr = '0;
      if (wr_due.size() == 0 || wr_due[0] != now) return wr;
      p = pulses[wr_pulse[0]];
      bin = wr_bin[0];
      void'(wr_due.pop_front());
      void'(wr_pulse.pop_front());
      void'(wr_bin.pop_front());
      wr.valid = 1;
      wr.sop = bin == 0;
      wr.eop = bin == p.length - 1;
      wr.ring_idx = ring_idx_t'(p.ring_idx);
      wr.bin = bin_t'(bin);
      wr.record = make_record(p.seq, bin);
      if (bin % RecordsPerBurst == 0) start_attempt(p, bin);
      if (bin % RecordsPerBurst == RecordsPerBurst - 1 && open_attempt != null) begin
        open_attempt.last_record_cycle = now;
      end
      return wr;
    endfunction

    // Accepted bursts without an AW when enable falls are discarded
    function void discard_unissued();
      foreach (attempts[i]) begin
        if (attempts[i].state inside {ATT_ACCEPTED, ATT_AMBIGUOUS} && attempts[i].aw_raise < 0) begin
          mark_dropped(attempts[i], ATT_DISCARDED);
        end
      end
    endfunction

    // ---------------------------------------------------------------
    // Demodulator side and scoreboard
    // ---------------------------------------------------------------

    function rec_req_t demod_drive();
      rec_req_t req;
      pulse_plan p;
      req = '0;
      if (req_pulse >= pulses.size()) return req;
      p = pulses[req_pulse];

      // Skip a refused launch, which asks for no bin
      if (p.refused && req_bin == 0) begin
        req_pulse++;
        if (req_pulse >= pulses.size()) return req;
        p = pulses[req_pulse];
      end
      if (p.phantom) return req;
      if (req_bin == 0 && !enable && !demod_in_drain) return req;
      if (now != p.start + 2 * longint'(req_bin)) return req;
      req.valid = 1;
      req.sop = req_bin == 0;
      req.eop = req_bin == p.length - 1;
      req.ring_idx = ring_idx_t'(p.ring_idx);
      req.bin = bin_t'(req_bin);
      if (req_bin == 0) begin
        p.req_start = now;
        if (p.index % 8 == 0 || p.length >= 16384) begin
          if (p.reinit) begin
            $display("cycle %0d: pulse %0d seq %0d, %0d bins, reinitialized", now, p.index,
                     p.seq % 65536, p.length);
          end else begin
            $display("cycle %0d: pulse %0d seq %0d, %0d bins", now, p.index, p.seq % 65536, p.length);
          end
        end
      end
      p.bins_asked = req_bin + 1;
      exp_pulse.push_back(req_pulse);
      exp_bin.push_back(req_bin);
      exp_due.push_back(now + RecReadLatency);
      wr_pulse.push_back(req_pulse);
      wr_bin.push_back(req_bin);
      wr_due.push_back(now + GaugeDelay);
      req_bin++;
      if (req_bin == p.length) begin
        req_bin = 0;
        req_pulse++;
      end
      return req;
    endfunction

    function void expected_status(int pulse, int bin, longint asked, output rec_status_e status,
                                  output logic [127:0] record);
      pulse_plan p;
      read_info info;
      int beat;
      logic [127:0] data;
      p = pulses[pulse];
      record = '0;
      if (p.reinit) begin
        status = REC_REINIT;
        return;
      end
      if (!reads.exists(key(pulse, bin / RecordsPerBurst))
          || reads[key(pulse, bin / RecordsPerBurst)].ar_raise > asked + 1) begin
        status = enable_at(asked) ? REC_SKIPPED : REC_LATE;
        return;
      end
      info = reads[key(pulse, bin / RecordsPerBurst)];
      beat = (bin % RecordsPerBurst) / 2;
      if (info.ar_raise == asked + 1) ar_at_next++;
      if (info.ar_raise == asked) ar_at_request++;
      if (info.beat_cycle[beat] == asked) beat_same_cycle++;
      if (info.beat_cycle[beat] == asked - 1) beat_cycle_before++;
      // Take a beat accepted in the request's own cycle as arrived
      if (info.beat_cycle[beat] < 0 || info.beat_cycle[beat] > asked) begin
        status = REC_LATE;
        return;
      end
      if (info.beat_resp[beat][1]) begin
        status = REC_RERR;
        return;
      end
      data = info.beat_data[beat][128*(bin%2)+:128];
      record = data;
      if (follows_refused(pulse) || record_tag(data) != 4'(p.seq - 1) || info.map_bit) status = REC_STALE;
      else status = REC_HIT;

      // Count first records served by an AR raised the cycle before and a beat in the request cycle
      if (bin % RecordsPerBurst == 0 && info.ar_raise == asked - 1 && info.beat_cycle[beat] == asked) begin
        if (status == REC_STALE) ar_before_stale++;
        else ar_before_hit++;
      end
    endfunction

    // Tell whether a pulse follows a refused launch, which wrote none of the records the pulse expects
    function bit follows_refused(int pulse);
      return pulse > 0 && pulses[pulse - 1].refused;
    endfunction

    // Port history of a bin for failure reports
    function string read_history(int pulse, int bin, longint asked);
      read_info info;
      int beat;
      if (!reads.exists(key(pulse, bin / RecordsPerBurst))) return $sformatf("asked %0d, no AR", asked);
      info = reads[key(pulse, bin / RecordsPerBurst)];
      beat = (bin % RecordsPerBurst) / 2;
      return $sformatf("asked %0d, AR raised %0d, beat %0d accepted %0d resp %0d, map bit %0d", asked,
                       info.ar_raise, beat, info.beat_cycle[beat], info.beat_resp[beat], info.map_bit);
    endfunction

    function void check_response(rec_rsp_t rsp, stream_events_t ev);
      rec_status_e status;
      logic [127:0] record;
      pulse_plan p;
      int pulse;
      int bin;
      bit ev_late;
      bit ev_skipped;
      bit ev_stale;
      bit ev_rerr_bin;
      if (exp_due.size() == 0 || exp_due[0] != now) begin
        if (rsp.valid) fail("record response with no request 8 cycles earlier");
        if (ev.late || ev.skipped || ev.stale || ev.rerr_bin) fail("bin event strobe without a response");
        return;
      end
      pulse = exp_pulse.pop_front();
      bin = exp_bin.pop_front();
      void'(exp_due.pop_front());
      p = pulses[pulse];
      expected_status(pulse, bin, now - RecReadLatency, status, record);
      p.counts[status]++;
      if (bin < RecordsPerBurst) p.first_burst[status]++;
      counts[status]++;
      if (!rsp.valid) begin
        fail($sformatf("no response for pulse %0d bin %0d", pulse, bin));
        return;
      end
      p.answered[rsp.status]++;
      if (ev.stale) p.stale_strobes++;
      if (status == REC_STALE && record_tag(record) == 4'(p.seq - 1)) p.tag_matches++;
      if (status == REC_STALE && record == make_record(p.seq - 17, bin)) p.reused_records++;
      if (rsp.status != status) begin
        fail($sformatf("pulse %0d bin %0d status %s, expected %s (%s)", pulse, bin, rsp.status.name(),
                       status.name(), read_history(pulse, bin, now - RecReadLatency)));
      end else if (rsp.record != record) begin
        fail($sformatf("pulse %0d bin %0d %s record %h, expected %h", pulse, bin, status.name(),
                       rsp.record, record));
      end

      // The burst with write errors and the superseded burst must never hit
      if (rsp.status == REC_HIT && test == "dr3_slverr" && p.burst_addr(bin / RecordsPerBurst) == mcfg.berr_addr
          && pulse >= 2 && pulse <= 41) begin
        fail($sformatf("pulse %0d bin %0d accepted while its burst's writes fail", pulse, bin));
      end
      if ((test == "superseded" || test == "superseded_aw") && pulse == 17 && bin < RecordsPerBurst) begin
        if (rsp.status == REC_HIT) fail($sformatf("pulse 17 bin %0d accepted a superseded record", bin));
      end

      // A hit must carry the record the previous pulse wrote
      if (rsp.valid && rsp.status == REC_HIT && rsp.record != make_record(p.seq - 1, bin)) begin
        fail($sformatf("pulse %0d bin %0d accepted a record not written by the previous pulse", pulse,
                       bin));
      end

      ev_late = status == REC_LATE;
      ev_skipped = status == REC_SKIPPED;
      ev_stale = status == REC_STALE;
      ev_rerr_bin = status == REC_RERR;
      if (ev.late != ev_late || ev.skipped != ev_skipped || ev.stale != ev_stale
          || ev.rerr_bin != ev_rerr_bin) begin
        fail($sformatf("pulse %0d bin %0d event strobes %b%b%b%b, expected %b%b%b%b", pulse, bin,
                       ev.late, ev.skipped, ev.stale, ev.rerr_bin, ev_late, ev_skipped, ev_stale,
                       ev_rerr_bin));
      end
    endfunction

    function void check_burst_events(stream_events_t ev);
      bit want;
      want = rerr_expect.size() > 0 && rerr_expect[0] == now;
      if (want) void'(rerr_expect.pop_front());
      if (ev.rerr != want) fail($sformatf("rerr strobe %0d, expected %0d", ev.rerr, want));
      want = berr_expect.size() > 0 && berr_expect[0] == now;
      if (want) void'(berr_expect.pop_front());
      if (ev.berr != want) fail($sformatf("berr strobe %0d, expected %0d", ev.berr, want));
      if (ev.dropped) drops_seen++;
      if (ev.dropped && trace_drops) $display("cycle %0d: dropped strobe", now);
    endfunction

    function void check_idle(axi_req_t req);
      bit quiet;
      quiet = reads_open == 0 && writes_open == 0 && aw_order.size() == 0 && w_order.size() == 0
          && !req.ar_valid && !req.aw_valid && !req.w_valid && ar_order.size() == 0;
      if (vif.idle && (enable_at(now - 1) || !quiet)) begin
        fail($sformatf("idle_o high with enable %0d, %0d reads and %0d writes open", enable_at(now - 1),
                       reads_open, writes_open));
      end
    endfunction

    // Outputs must be quiet in reset
    function void check_reset_outputs();
      if (vif.axi_req.ar_valid || vif.axi_req.aw_valid || vif.axi_req.w_valid || vif.axi_req.r_ready
          || vif.axi_req.b_ready || vif.rec_rsp != '0 || vif.events != '0) begin
        fail($sformatf("outputs not quiet in reset: ar %0d aw %0d w %0d rready %0d bready %0d rsp %0d events %b",
                       vif.axi_req.ar_valid, vif.axi_req.aw_valid, vif.axi_req.w_valid,
                       vif.axi_req.r_ready, vif.axi_req.b_ready, vif.rec_rsp != '0, vif.events));
      end
    endfunction

    // Forget everything in flight, as a reset of the block does
    function void reset_tracking(bit partner);
      reads.delete();
      read_unwritten.delete();
      ar_order.delete();
      reads_open = 0;
      rerr_expect.delete();
      berr_expect.delete();
      foreach (attempts[i]) begin
        if (attempts[i].state inside {ATT_ACCEPTED, ATT_AMBIGUOUS} && attempts[i].b_cycle < 0) begin
          attempts[i].state = ATT_DISCARDED;
        end
      end
      unresolved = attempts.size();
      aw_ptr = attempts.size();
      aw_order.delete();
      w_order.delete();
      b_order.delete();
      held.delete();
      open_attempt = null;
      writes_open = 0;
      w_bursts_started = 0;
      aw_raised = 0;
      ar_open = 0;
      aw_open = 0;
      w_waiting = 0;
      w_beat = 0;
      foreach (fw_map[i]) fw_map[i] = 0;
      foreach (last_drop_order[i]) last_drop_order[i] = -1;
      exp_pulse.delete();
      exp_bin.delete();
      exp_due.delete();
      wr_pulse.delete();
      wr_bin.delete();
      wr_due.delete();
      if (partner) mem.reset();
    endfunction

    // ---------------------------------------------------------------
    // Main loop
    // ---------------------------------------------------------------

    function void cycle();
      axi_req_t req;
      axi_rsp_t rsp;
      rec_req_t rreq;
      rec_wr_t rwr;
      bit enable_before;

      req = vif.axi_req;
      enable_before = enable;
      hooks();
      enable_hist[now % 64] = enable;
      if (enable_before && !enable) enable_fall = now;

      // Ring entries are written one launch ahead
      foreach (pulses[i]) begin
        if (pulses[i].ring_write == now) vif.ring[pulses[i].ring_idx] = entry_of(pulses[i]);
      end

      mem.drive(now);
      mem.apply(rsp);
      check_port(req, rsp);
      mem.update(now, req);

      // Rewrite the entry only after this cycle's AR is checked, because ARVALID of this cycle was
      // decided on the old entry
      if (test == "reenable_reinit_partial" && drain_end >= 0 && rewrite_cycle < 0
          && now == drain_end + RewriteDelay) begin
        reinit_held();
      end
      if (held_launched() && drain_end >= 0 && rewrite_cycle < 0 && now == drain_end + RewriteDelay) begin
        reinit_after_held();
      end
      if (refused_run() && drain_end >= 0 && rewrite_cycle < 0 && now == drain_end + RewriteDelay) begin
        arm_after_held();
      end
      if (test == "reenable_reinit_early" && rewrite_cycle < 0 && pulses[held_index].req_start >= 0
          && now == pulses[held_index].req_start + ArmDelay) begin
        arm_after_held();
      end
      if (mcfg.just_in_time && req.ar_valid && mem.ar_ready && ar_order.size() > 0) begin
        time_beats(mem.reads[$], ar_order[$]);
      end
      if (enable_fall >= 0 && now == enable_fall + 1) discard_unissued();

      rwr = gauge_drive();
      rreq = demod_drive();
      check_response(vif.rec_rsp, vif.events);
      check_burst_events(vif.events);
      check_idle(req);

      vif.axi_rsp = rsp;
      vif.rec_wr = rwr;
      vif.rec_req = rreq;
      vif.enable = enable;
    endfunction

    task reset_dut(int cycles, bit partner);
      vif.rst_n = 0;
      vif.rec_req = '0;
      vif.rec_wr = '0;
      vif.axi_rsp = '0;
      reset_tracking(partner);
      repeat (cycles) begin
        @(negedge vif.clk);
        now++;
        check_reset_outputs();
        enable_hist[now % 64] = enable;
      end
      vif.rst_n = 1;
      epoch = now + 1;
    endtask

    // Last cycle of the run: the final asked-for pulse plus time for its writes to finish
    function longint plan_end();
      return pulses[$-1].start + 2 * longint'(pulses[$-1].length) + 20_000;
    endfunction

    task run();
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test)) test = "order";
      trace_drops = $test$plusargs("trace_drops");
      rng = new(longint'(seed));
      $display("streamer test %s, seed %0d", test, seed);
      setup();
      add_phantom();
      mem = new(vif, rng, mcfg);
      if (test == "raw_garbage") mem.garbage_tag = pulses[0].seq % 16;

      // Tag unwritten memory so that no pulse takes it for its predecessor's record
      if (test inside {"reenable_refused", "reenable_refused_tag_reuse"}) begin
        mem.garbage_tag = (pulses[held_index + 1].seq + 8) % 16;
      end

      // Give every unwritten record the tag that the pulse after the refused one expects
      if (test == "reenable_refused_tag") mem.garbage_tag = pulses[held_index + 1].seq % 16;

      watchdog = plan_end() + 200_000;
      vif.ring = '0;
      enable = 1;
      vif.enable = 1;
      now = 0;
      reset_tracking(1);

      // Drop reset at time 0 and start counting at the first clock edge
      vif.rst_n = 0;
      @(posedge vif.clk);
      reset_dut(10, 1);

      while (now < plan_end() && errors < MaxErrors) begin
        @(negedge vif.clk);
        now++;
        if ((test == "reset_mid" || test == "reset_noreinit") && now == pulses[3].start + 7001) begin
          $display("cycle %0d: reset of the block and its memory partner in pulse 3", now);
          reset_mid_traffic();
        end
        if (vif.idle && !enable && req_bin == 0 && wr_due.size() == 0 && exp_due.size() == 0) begin
          if (test == "drain" && !restarted) restart_after_drain(1);
          if (test == "stress" || test == "drain_sweep") restart_after_drain(0);
        end
        cycle();
        if (now >= watchdog) begin
          fail("cycle watchdog");
          break;
        end
      end
      finish();
    endtask

    // Reset mid-traffic with the partner, then continue with a reinitialized pulse
    task reset_mid_traffic();
      int next;
      next = 4;
      reset_dut(6, 1);
      restart_plan(next, now + 1, 1);
      if (test == "reset_noreinit") begin
        pulses[next].reinit = 0;
        vif.ring[pulses[next].ring_idx] = entry_of(pulses[next]);
      end
      $display("cycle %0d: first request after reset, pulse %0d", now + 1, next);
    endtask

    // Restart after idle, with or without a reset of the block alone
    task restart_after_drain(bit with_reset);
      int next;
      check_drained();
      next = req_pulse;
      if (with_reset) begin
        $display("cycle %0d: idle after drain, resetting the block alone", now);
        reset_dut(4, 0);
      end
      enable = 1;
      vif.enable = 1;
      enable_fall = -1;
      epoch = now + 1;
      restart_plan(next, now + 1, with_reset);
      $display("cycle %0d: enable set, pulse %0d is reinitialized", now, next);
    endtask

    // Move pulse next to start at the given cycle, reinitialized, and keep the rest in step
    function void restart_plan(int next, longint start, bit trim);
      longint shift;
      pulse_plan successor;
      int slot;
      if (trim) begin
        pulses = pulses[0:next + 3];
        pulses[$].phantom = 1;
      end
      shift = start - pulses[next].start;
      for (int i = next; i < pulses.size(); i++) begin
        pulses[i].start += shift;
        pulses[i].ring_write += shift;
        pulses[i].req_start = -1;
        pulses[i].bins_asked = 0;
      end

      // Write the rewritten entry now, as the ARM does
      pulses[next].reinit = 1;
      pulses[next].ring_write = -1;
      vif.ring[pulses[next].ring_idx] = entry_of(pulses[next]);

      // Leave the entry after it to the pulse's launch, never with the ARM's own entry. The control
      // writes it only then, and the streamer's hold after a drain ends only while it is missing.
      successor = pulses[next + 1];
      slot = successor.ring_idx;
      if (vif.ring[slot].valid && vif.ring[slot].seq == 16'(successor.seq)) begin
        fail($sformatf("pulse %0d restarted after its launch wrote the entry of pulse %0d", next, next + 1));
      end
      successor.ring_write = pulses[next].start - RingLead;
      if (successor.ring_write <= now) successor.ring_write = now + 1;
      req_pulse = next;
      req_bin = 0;
      rd_pulse = next;
      rd_burst = 0;
      restarted = 1;
    endfunction

    function void check_drained();
      if (reads_open != 0 || writes_open != 0 || w_order.size() != 0) begin
        fail($sformatf("idle with %0d reads, %0d writes and %0d W bursts open", reads_open, writes_open,
                       w_order.size()));
      end
    endfunction

    // Check one write attempt per burst, and a B for each accepted one
    function void check_written_once(int first, int last);
      int made[longint];
      int accepted;
      int dropped;
      foreach (attempts[i]) begin
        longint id;
        if (attempts[i].pulse < first || attempts[i].pulse > last) continue;
        id = key(attempts[i].pulse, attempts[i].burst);
        made[id] = made.exists(id) ? made[id] + 1 : 1;
        if (attempts[i].state == ATT_ACCEPTED) begin
          accepted++;
          if (attempts[i].b_cycle < 0 || attempts[i].w_beats != BurstBeats) begin
            fail($sformatf("pulse %0d burst %0d accepted but not written", attempts[i].pulse, attempts[i].burst));
          end
        end else begin
          dropped++;
        end
      end
      for (int n = first; n <= last; n++) begin
        for (int k = 0; k < pulses[n].bursts(); k++) begin
          if (!made.exists(key(n, k))) fail($sformatf("pulse %0d burst %0d made no write attempt", n, k));
          else if (made[key(n, k)] != 1) begin
            fail($sformatf("pulse %0d burst %0d made %0d write attempts", n, k, made[key(n, k)]));
          end
        end
      end
      $display("pulses %0d to %0d: %0d bursts written, %0d dropped or discarded", first, last, accepted, dropped);
    endfunction

    // Check that the held pulse's successor entry came at its launch, after the ARM rewrite
    function void check_rewrite_order();
      longint launch;
      launch = pulses[held_index + 1].ring_write;
      $display("pulse %0d: entry rewritten at cycle %0d, launched at cycle %0d", held_index, rewrite_cycle, launch);
      if (rewrite_cycle < 0 || launch <= rewrite_cycle) fail("the held pulse's successor entry came with the ARM rewrite");
    endfunction

    // Targets of the re-enable runs
    function void reenable_finish();
      pulse_plan held;
      int last;
      int early;
      int late;
      held = pulses[held_index];
      last = pulses.size() - 2;
      if (drain_start < 0 || drain_end < 0) begin
        fail("the drain around the held pulse never happened");
        return;
      end

      // Split the held pulse's reads at the drain
      foreach (reads[k]) begin
        if (reads[k].pulse != held_index) continue;
        if (reads[k].ar_raise <= drain_start) early++;
        else if (reads[k].ar_raise > drain_end) late++;
        else fail($sformatf("pulse %0d burst %0d read during the drain", held_index, reads[k].burst));
      end
      $display("pulse %0d: %0d bursts read before the drain and %0d after it, %0d reads open when it started",
               held_index, early, late, reads_open_at_drain);
      $display("pulse %0d: HIT %0d, LATE %0d, SKIPPED %0d, STALE %0d, REINIT %0d", held_index, held.counts[REC_HIT],
               held.counts[REC_LATE], held.counts[REC_SKIPPED], held.counts[REC_STALE], held.counts[REC_REINIT]);
      if (ars_raised != reads.num()) fail($sformatf("%0d ARs for %0d bursts", ars_raised, reads.num()));
      check_written_once(held_index - 1, last);

      // Place the drain against the held pulse's window
      if (test == "reenable_window") begin
        if (idle_cycle < 0 || idle_cycle >= held.req_start) fail("not idle before the held pulse's window");
        if (drain_end <= held.req_start) fail("enable set again before the held pulse's window");
      end else begin
        if (held.req_start < 0 || drain_end >= held.req_start) begin
          fail("enable not set again before the held pulse's window");
        end
        if (test != "reenable_short" && idle_cycle < 0) fail("idle_o never rose in the drain");
      end

      case (test)
        "reenable_ahead": begin
          if (early != held.bursts() || late != 0) fail("the held pulse was not read ahead whole, once");
        end
        "reenable_partial", "reenable_short": begin
          if (early == 0 || early == held.bursts()) fail("the drain did not split the held pulse's reads");
          if (early + late != held.bursts()) fail("the held pulse's bursts were not all read once");
          if (reads_open_at_drain == 0) fail("no read was open when the drain started");
        end
        "reenable_reinit": begin
          check_rewrite_order();
          if (held.counts[REC_REINIT] != held.length) fail("the held pulse was not reinitialized");
          if (late != 0) fail("the reinitialized pulse was read");
        end
        "reenable_reinit_partial": begin
          check_rewrite_order();
          if (held.counts[REC_REINIT] != held.length) fail("the held pulse was not reinitialized");
          if (early == 0 || early == held.bursts()) fail("the drain did not split the held pulse's reads");
          foreach (reads[k]) begin
            if (reads[k].pulse == held_index && reads[k].ar_raise > rewrite_cycle) begin
              fail($sformatf("pulse %0d burst %0d read after its entry was rewritten", held_index, reads[k].burst));
            end
          end
        end
        "reenable_window": begin
          if (early != PrefetchSlots) fail("the prefetch was not full when the drain started");
          if (late != held.bursts() - WindowRiseBin / RecordsPerBurst - 1) begin
            fail($sformatf("%0d bursts of the held pulse read after enable rose", late));
          end
          if (held.counts[REC_HIT] < PrefetchSlots * RecordsPerBurst || held.counts[REC_LATE] == 0
              || held.counts[REC_SKIPPED] == 0) begin
            fail("the held pulse did not get HIT, LATE and SKIPPED bins");
          end
        end
        default: ;
      endcase

      // Check every other pulse served in full
      for (int n = 1; n <= last; n++) begin
        if (n == held_index && test inside {"reenable_window", "reenable_reinit", "reenable_reinit_partial"}) continue;
        if (n == held_index + 1 && held_launched()) begin
          if (pulses[n].counts[REC_REINIT] != pulses[n].length) begin
            fail($sformatf("pulse %0d after the held pulse is not reinitialized", n));
          end
          continue;
        end
        check_hit(n);
      end
    endfunction

    // Flag every read at the pre-drain area raised after the drain started. The held pulse of these
    // runs is either read whole before the drain or reinitialized, so no pulse may read there later.
    function void check_old_area(logic [AxiAddrWidth-13:0] base, int length);
      longint low;
      longint high;
      int count;
      low = longint'(base) << 12;
      high = low + 16 * longint'(length);
      foreach (reads[k]) begin
        if (reads[k].ar_raise <= drain_start || reads[k].addr < low || reads[k].addr >= high) continue;
        count++;
        fail($sformatf("AR %h at the pre-drain area raised at cycle %0d, for pulse %0d burst %0d", reads[k].addr,
                       reads[k].ar_raise, reads[k].pulse, reads[k].burst));
      end
      $display("pre-drain area: %0d reads after the drain", count);
    endfunction

    // Check that each pulse from first to last is read whole ahead of its own launch and that every bin
    // is HIT. The AR checker already fails a read raised before the previous pulse's bin 0 request.
    function void check_read_ahead(int first, int last);
      for (int n = first; n <= last; n++) begin
        pulse_plan p;
        longint prev_start;
        longint launch;
        longint earliest;
        longint latest;
        int count;
        p = pulses[n];
        prev_start = pulses[n - 1].req_start;
        launch = pulses[n + 1].ring_write;
        earliest = -1;
        latest = -1;
        foreach (reads[k]) begin
          if (reads[k].pulse != n) continue;
          count++;
          if (earliest < 0 || reads[k].ar_raise < earliest) earliest = reads[k].ar_raise;
          if (reads[k].ar_raise > latest) latest = reads[k].ar_raise;
          if (reads[k].ar_raise >= launch) begin
            fail($sformatf("pulse %0d burst %0d read at cycle %0d, not ahead of its launch at cycle %0d", n,
                           reads[k].burst, reads[k].ar_raise, launch));
          end
        end
        $display("pulse %0d: %0d bursts read from cycle %0d to %0d, pulse %0d bin 0 at %0d, launch at %0d", n,
                 count, earliest, latest, n - 1, prev_start, launch);
        $display("pulse %0d: HIT %0d, LATE %0d, SKIPPED %0d, STALE %0d, REINIT %0d", n, p.counts[REC_HIT],
                 p.counts[REC_LATE], p.counts[REC_SKIPPED], p.counts[REC_STALE], p.counts[REC_REINIT]);
        if (count != p.bursts()) fail($sformatf("pulse %0d has %0d of its %0d bursts read", n, count, p.bursts()));
        check_hit(n);
      end
    endfunction

    // Check that every bin of a pulse was HIT
    function void check_hit(int n);
      if (pulses[n].counts[REC_HIT] != pulses[n].length) begin
        fail($sformatf("pulse %0d has %0d HIT bins of %0d", n, pulses[n].counts[REC_HIT], pulses[n].length));
      end
    endfunction

    // Check that the drain, the idle and the ARM rewrite of a re-enable run all happened
    function bit drain_and_arm_seen();
      if (drain_start < 0 || drain_end < 0 || rewrite_cycle < 0) begin
        fail("the drain or the ARM rewrite never happened");
        return 0;
      end
      if (idle_cycle < 0) fail("idle_o never rose in the drain");
      return 1;
    endfunction

    // Targets of the run whose first launch after the ARM is refused
    function void refused_finish();
      pulse_plan held;
      pulse_plan refused;
      pulse_plan after;
      int last;
      int early;
      int late;
      int own;
      longint first_read;
      held = pulses[held_index];
      refused = pulses[held_index + 1];
      after = pulses[held_index + 2];
      last = pulses.size() - 2;
      if (!drain_and_arm_seen()) return;
      if (held.req_start < 0 || drain_end >= held.req_start) begin
        fail("enable not set again before the held pulse's window");
      end

      // Report the held pulse's reads around the drain
      foreach (reads[k]) begin
        if (reads[k].pulse != held_index) continue;
        if (reads[k].ar_raise <= drain_start) early++;
        else late++;
      end
      $display("pulse %0d: %0d bursts read before the drain and %0d after it", held_index, early, late);

      // Check that the refused pulse's successor entry comes after the ARM rewrite
      $display("pulse %0d: entry rewritten at cycle %0d, refused launch at cycle %0d", refused.index, rewrite_cycle,
               after.ring_write);
      if (after.ring_write <= rewrite_cycle) fail("the refused pulse's successor entry came with the ARM rewrite");

      // Report the pulse after the refused one, which the AR checker lets read only from its own bin 0
      first_read = -1;
      foreach (reads[k]) begin
        if (reads[k].pulse != after.index) continue;
        own++;
        if (first_read < 0 || reads[k].ar_raise < first_read) first_read = reads[k].ar_raise;
      end
      $display("pulse %0d: bin 0 at cycle %0d, %0d bursts read from cycle %0d", after.index, after.req_start, own,
               first_read);
      $display("pulse %0d: HIT %0d, LATE %0d, SKIPPED %0d, STALE %0d", after.index, after.counts[REC_HIT],
               after.counts[REC_LATE], after.counts[REC_SKIPPED], after.counts[REC_STALE]);
      check_after_refused(after);

      check_old_area(held.base, held.length);
      for (int n = 1; n <= held_index; n++) begin
        if (!pulses[n].reinit) check_hit(n);
        else if (pulses[n].counts[REC_REINIT] != pulses[n].length) fail($sformatf("pulse %0d not reinitialized", n));
      end
      check_read_ahead(held_index + 3, last);
      if (ars_raised != reads.num()) fail($sformatf("%0d ARs for %0d bursts", ars_raised, reads.num()));
      check_written_once(held_index - 1, held_index);
      check_written_once(held_index + 2, last);
    endfunction

    // Check that the pulse after the refused launch has no HIT, and that the tag runs gave it records with the
    // tag it expects, from unwritten memory or from the pulse 16 below the refused one
    function void check_after_refused(pulse_plan after);
      int arrived;
      arrived = after.counts[REC_STALE];
      $display("pulse %0d answered: HIT %0d, LATE %0d, SKIPPED %0d, STALE %0d, %0d stale strobes", after.index,
               after.answered[REC_HIT], after.answered[REC_LATE], after.answered[REC_SKIPPED],
               after.answered[REC_STALE], after.stale_strobes);
      $display("pulse %0d: %0d records arrived in time, %0d with tag %0d, %0d written by seq %0d", after.index, arrived,
               after.tag_matches, (after.seq - 1) % 16, after.reused_records, after.seq - 17);
      if (after.answered[REC_HIT] != 0) begin
        fail($sformatf("pulse %0d after the refused launch has %0d HIT bins", after.index, after.answered[REC_HIT]));
      end
      if (after.stale_strobes != arrived) begin
        fail($sformatf("pulse %0d has %0d stale strobes for %0d STALE bins", after.index, after.stale_strobes, arrived));
      end
      case (test)
        "reenable_refused_tag": begin
          if (arrived == 0 || after.tag_matches != arrived) begin
            fail($sformatf("pulse %0d got %0d records in time, %0d with its expected tag", after.index, arrived,
                           after.tag_matches));
          end
        end
        "reenable_refused_tag_reuse": begin
          if (arrived == 0 || after.reused_records != arrived || after.tag_matches != arrived) begin
            fail($sformatf("pulse %0d got %0d records in time, %0d written 16 pulses before the refused one",
                           after.index, arrived, after.reused_records));
          end
        end
        default: ;
      endcase
    endfunction

    // Targets of the run whose reinitialized held pulse is asked for before the ARM
    function void reinit_early_finish();
      pulse_plan held;
      pulse_plan next;
      int last;
      int before_arm;
      int after_arm;
      held = pulses[held_index];
      next = pulses[held_index + 1];
      last = pulses.size() - 2;
      if (!drain_and_arm_seen()) return;

      // Check that the held pulse's bin 0 request falls between the drain and the ARM
      $display("pulse %0d: launched at cycle %0d, drain %0d to %0d, bin 0 at %0d, ARM at %0d, next launch at %0d",
               held_index, next.ring_write, drain_start, drain_end, held.req_start, rewrite_cycle,
               pulses[held_index + 2].ring_write);
      if (held.req_start < 0 || held.req_start <= drain_end) fail("the held pulse was not asked for after the drain");

      // Check that the pulse after the held one is never read
      foreach (reads[k]) begin
        if (reads[k].pulse != next.index) continue;
        if (reads[k].ar_raise <= rewrite_cycle) before_arm++;
        else after_arm++;
        fail($sformatf("pulse %0d burst %0d read at %h, cycle %0d, with its entry from before the drain", next.index,
                       reads[k].burst, reads[k].addr, reads[k].ar_raise));
      end
      $display("pulse %0d: %0d bursts read before the ARM rewrite and %0d after it", next.index, before_arm,
               after_arm);

      check_old_area(held.base, held.length);
      for (int n = 1; n < held_index; n++) check_hit(n);
      check_read_ahead(held_index + 2, last);
      if (ars_raised != reads.num()) fail($sformatf("%0d ARs for %0d bursts", ars_raised, reads.num()));
      check_written_once(held_index - 1, last);
    endfunction

    // End-of-test checks and the per-test targets
    function void finish();
      int invalid;
      $display("statuses: HIT %0d, LATE %0d, SKIPPED %0d, STALE %0d, RERR %0d, REINIT %0d",
               counts[REC_HIT], counts[REC_LATE], counts[REC_SKIPPED], counts[REC_STALE],
               counts[REC_RERR], counts[REC_REINIT]);
      $display("write attempts %0d, dropped or discarded %0d, dropped strobes %0d", attempts.size(),
               drops_expected, drops_seen);
      $display("outstanding peaks: %0d reads, %0d writes", reads_peak, writes_peak);
      $display("boundaries: AR raised at t %0d, at t+1 %0d, R beat at t %0d, at t-1 %0d", ar_at_request,
               ar_at_next, beat_same_cycle, beat_cycle_before);
      $display("first records read with the AR at t-1 and the beat at t: %0d HIT, %0d STALE", ar_before_hit,
               ar_before_stale);
      if (exp_due.size() != 0) fail($sformatf("%0d responses never checked", exp_due.size()));
      if (reads_open != 0 || writes_open != 0) begin
        fail($sformatf("%0d reads and %0d writes still open at the end", reads_open, writes_open));
      end
      if (drops_seen != drops_expected) fail("dropped strobes differ from the dropped attempts");

      case (test)
        "throughput": begin
          for (int n = 1; n < pulses.size() - 1; n++) begin
            invalid = pulses[n].counts[REC_LATE] + pulses[n].counts[REC_SKIPPED]
                + pulses[n].counts[REC_STALE] + pulses[n].counts[REC_RERR];
            $display("pulse %0d: %0d streamer-invalidated bins", n, invalid);
            if (invalid != 0) fail($sformatf("pulse %0d has %0d streamer-invalidated bins", n, invalid));
          end
        end
        "latency_burst": begin
          invalid = pulses[2].counts[REC_LATE] + pulses[2].counts[REC_SKIPPED];
          $display("pulse 2: %0d late or skipped bins", invalid);
          if (invalid == 0) fail("the latency burst caused no late bin");
          if (pulses[4].counts[REC_HIT] != pulses[4].length || pulses[5].counts[REC_HIT] != pulses[5].length) begin
            fail("no recovery after the latency burst");
          end
        end
        "dr12_1us": if (drops_expected != 0) fail($sformatf("%0d drops with 1 us stalls", drops_expected));
        "dr12_3us": if (drops_expected == 0) fail("no drop with 3 us stalls");
        "superseded", "superseded_aw": begin
          $display("pulse 17 burst 0: %0d stale bins", pulses[17].first_burst[REC_STALE]);
          if (pulses[17].first_burst[REC_STALE] != RecordsPerBurst) fail("pulse 17 burst 0 not stale");
          if (pulses[19].counts[REC_HIT] != pulses[19].length) fail("no recovery after the stall");
        end
        "dr3_slverr", "dr3_awready": begin
          if (pulses[$-1].counts[REC_HIT] != pulses[$-1].length) fail("no recovery after the write errors");
        end
        "rerr": if (counts[REC_RERR] == 0) fail("no R error bin");
        "edge_ar": if (ar_at_next == 0 || counts[REC_SKIPPED] == 0) begin
          fail("AR boundary not reached");
        end
        "edge_rbeat": if (beat_same_cycle == 0 || beat_cycle_before == 0) fail("R beat boundary not reached");
        "map_deadline": if (ar_before_hit == 0 || ar_before_stale == 0) begin
          fail("no HIT and STALE first record with the AR raised the cycle before its request");
        end
        "stress", "drain_sweep": if (!restarted) fail("enable was never set again after a drain");
        "drain", "reset_mid", "reset_noreinit": begin
          if (!restarted) fail("the block was never restarted");
          if (pulses[$-1].counts[REC_HIT] != pulses[$-1].length) fail("no recovery after the reset");
        end
        "reenable_refused", "reenable_refused_tag", "reenable_refused_tag_reuse": refused_finish();
        "reenable_reinit_early": reinit_early_finish();
        default: if (test.len() > 8 && test.substr(0, 8) == "reenable_") reenable_finish();
      endcase

      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
    endfunction
  endclass

endpackage

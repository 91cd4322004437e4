// Random latency, stall and error profile of the AXI4 memory

class jd_rand_mem_profile;
  typedef enum bit [1:0] {
    MemInSpec,
    MemBursts,
    MemErrors
  } kind_e;

  rand kind_e kind;
  rand bit [11:0] read_latency_min;
  rand bit [11:0] read_latency_max;
  rand bit [7:0] write_latency_min;
  rand bit [7:0] write_latency_max;
  rand bit [9:0] write_stall_permille;
  rand bit [1:0] bursts;
  rand bit [13:0] burst_latency;
  rand bit [11:0] burst_cycles;
  rand bit [11:0] burst_start;
  rand bit [1:0] read_errors;
  rand bit [1:0] write_errors;
  rand bit [11:0] error_burst;

  // Read latency of the throughput target, 200 ns to 1.5 us in cycles, and its write-stall share
  localparam int unsigned SpecLatencyMin = 107;
  localparam int unsigned SpecLatencyMax = 800;
  localparam int unsigned SpecStallPermille = 300;

  // Prefetch look-ahead in cycles
  localparam int unsigned PrefetchCycles = 2048;

  // Bursts of the window that errors may hit
  int unsigned window_bursts = 32;

  // Set to keep every draw inside the throughput target
  bit in_spec_only;

  // Weight the kinds through a free pick, because a weighted bucket that meets in_spec_only fails the draw
  rand bit [1:0] kind_pick;

  constraint c_kind {
    kind_pick dist {
      0 := 2,
      1 := 1,
      2 := 1,
      3 := 0
    };
    in_spec_only -> kind == MemInSpec;
    (!in_spec_only && kind_pick == 0) -> kind == MemInSpec;
    (!in_spec_only && kind_pick == 1) -> kind == MemBursts;
    (!in_spec_only && kind_pick == 2) -> kind == MemErrors;
    kind <= MemErrors;
  }

  constraint c_latency {
    read_latency_min >= 1;
    read_latency_min <= read_latency_max;
    read_latency_max <= SpecLatencyMax;
    write_latency_min >= 1;
    write_latency_min <= write_latency_max;
    write_latency_max <= 60;
    write_stall_permille <= SpecStallPermille;
    read_latency_max dist {
      SpecLatencyMax := 1,
      [1 : SpecLatencyMax - 1] :/ 2
    };
    write_stall_permille dist {
      SpecStallPermille := 1,
      0 := 1,
      [1 : SpecStallPermille - 1] :/ 2
    };
  }

  constraint c_bursts {
    kind == MemBursts -> bursts >= 1;
    kind != MemBursts -> bursts == 0;
    burst_latency inside {[SpecLatencyMax + 1 : 6000]};
    burst_cycles inside {[50 : 2000]};
    burst_start inside {[0 : 3000]};
    burst_latency dist {
      [SpecLatencyMax + 1 : PrefetchCycles] :/ 1,
      [PrefetchCycles + 1 : 6000] :/ 1
    };
  }

  constraint c_errors {
    kind == MemErrors -> read_errors + write_errors >= 1;
    kind != MemErrors -> read_errors == 0 && write_errors == 0;
    error_burst < window_bursts;
  }

  // Check a drawn profile against the rules above, written apart from the constraints
  function bit legal();
    if (in_spec_only && kind != MemInSpec) return 0;
    if (read_latency_min < 1 || read_latency_min > read_latency_max || read_latency_max > SpecLatencyMax) return 0;
    if (write_latency_min < 1 || write_latency_min > write_latency_max || write_latency_max > 60) return 0;
    if (write_stall_permille > SpecStallPermille) return 0;
    if ((kind == MemBursts) != (bursts != 0)) return 0;
    if (burst_latency <= SpecLatencyMax || burst_latency > 6000 || burst_cycles < 50 || burst_cycles > 2000) return 0;
    if ((kind == MemErrors) != (read_errors + write_errors != 0)) return 0;
    return error_burst < window_bursts;
  endfunction

  function bit draw();
    if (!randomize()) begin
      jd_rand_stats::fail("mem_profile: randomize() failed");
      return 0;
    end
    if (!legal()) jd_rand_stats::fail({"mem_profile: draw breaks its rules: ", describe()});
    jd_rand_stats::note("mem_profile");
    jd_rand_stats::note({"mem_profile ", kind.name()});
    jd_rand_stats::note("mem_profile latency 1.5 us", read_latency_max == SpecLatencyMax);
    jd_rand_stats::note("mem_profile fixed latency", read_latency_min == read_latency_max);
    jd_rand_stats::note("mem_profile stall 30 %", write_stall_permille == SpecStallPermille);
    jd_rand_stats::note("mem_profile burst beyond prefetch", bursts != 0 && burst_latency > PrefetchCycles);
    jd_rand_stats::note("mem_profile read and write errors", read_errors != 0 && write_errors != 0);
    return 1;
  endfunction

  // Set the memory's knobs, with bursts and errors placed after cycle now
  function void apply(jd_axi_mem mem, longint unsigned now, longint unsigned state_base);
    mem.rd_lat_min = read_latency_min;
    mem.rd_lat_max = read_latency_max;
    mem.b_lat_min = write_latency_min;
    mem.b_lat_max = write_latency_max;
    mem.w_stall_frac = real'(write_stall_permille) / 1000.0;
    for (int i = 0; i < int'(bursts); i++) begin
      jd_axi_mem::window_t window;
      window.start = now + burst_start + longint'(i) * (burst_cycles + 1000);
      window.stop = window.start + burst_cycles;
      window.latency = burst_latency;
      mem.lat_windows.push_back(window);
    end
    for (int i = 0; i < int'(read_errors); i++)
      mem.rerr_addr[40'(state_base + 512 * ((error_burst + 5 * i) % window_bursts))] = 1;
    for (int i = 0; i < int'(write_errors); i++)
      mem.berr_addr[40'(state_base + 512 * ((error_burst + 7 * i + 3) % window_bursts))] = 1;
  endfunction

  function string describe();
    return $sformatf({"%s read %0d-%0d, write response %0d-%0d, W stall %0d/1000, %0d bursts of %0d cycles at %0d",
                      " from %0d, %0d read and %0d write errors from burst %0d"},
                     kind.name(), read_latency_min, read_latency_max, write_latency_min, write_latency_max,
                     write_stall_permille, bursts, burst_latency, burst_cycles, burst_start, read_errors,
                     write_errors, error_burst);
  endfunction
endclass

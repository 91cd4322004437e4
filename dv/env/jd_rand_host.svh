// Random backpressure profile of the trace stream sink

class jd_rand_host_profile;
  typedef enum bit [1:0] {
    HostFree,
    HostDuty,
    HostStallIn,
    HostStallAcross
  } kind_e;

  rand kind_e kind;
  rand bit [9:0] ready_permille;
  rand bit [1:0] stalls;
  rand bit [12:0] stall_cycles;
  rand bit [12:0] stall_start;
  rand bit [1:0] across_periods;

  // Pick the corners through a free variable, because a weighted bucket that meets another constraint fails the draw
  rand bit [2:0] duty_pick;

  constraint c_kind {
    kind dist {
      HostFree := 2,
      HostDuty := 3,
      HostStallIn := 2,
      HostStallAcross := 1
    };
  }

  constraint c_duty {
    duty_pick dist {
      0 := 1,
      1 := 1,
      [2 : 7] :/ 2
    };
    ready_permille <= 1000;
    kind == HostFree -> ready_permille == 1000;
    kind != HostFree -> ready_permille inside {[300 : 1000]};
    (kind != HostFree && duty_pick == 0) -> ready_permille == 300;
    (kind != HostFree && duty_pick == 1) -> ready_permille == 1000;
  }

  constraint c_stalls {
    kind == HostStallIn -> stalls >= 1;
    kind != HostStallIn -> stalls == 0;
    stall_cycles inside {[100 : 6000]};
    stall_start inside {[0 : 2000]};
    kind == HostStallAcross -> across_periods inside {[1 : 2]};
    kind != HostStallAcross -> across_periods == 0;
  }

  function bit legal();
    if (ready_permille > 1000 || (kind == HostFree && ready_permille != 1000)) return 0;
    if (kind != HostFree && ready_permille < 300) return 0;
    if ((kind == HostStallIn) != (stalls != 0)) return 0;
    if (stall_cycles < 100 || stall_cycles > 6000 || stall_start > 2000) return 0;
    return (kind == HostStallAcross) == (across_periods inside {1, 2}) && across_periods <= 2;
  endfunction

  function bit draw();
    if (!randomize()) begin
      jd_rand_stats::fail("host_profile: randomize() failed");
      return 0;
    end
    if (!legal()) jd_rand_stats::fail({"host_profile: draw breaks its rules: ", describe()});
    jd_rand_stats::note("host_profile");
    jd_rand_stats::note({"host_profile ", kind.name()});
    jd_rand_stats::note("host_profile duty 30 %", ready_permille == 300);
    jd_rand_stats::note("host_profile several stalls in a trace", stalls > 1);
    jd_rand_stats::note("host_profile stall over two traces", across_periods == 2);
    return 1;
  endfunction

  // Set TREADY's duty and place the stall runs from cycle now
  function void apply(jd_axis_sink sink, longint unsigned now, longint unsigned period_cycles);
    jd_axis_sink::window_t window;
    sink.ready_prob = real'(ready_permille) / 1000.0;
    for (int i = 0; i < int'(stalls); i++) begin
      window.start = now + stall_start + longint'(i) * (stall_cycles + 500);
      window.stop = window.start + stall_cycles;
      sink.stall_windows.push_back(window);
    end
    if (across_periods != 0) begin
      window.start = now;
      window.stop = now + across_periods * period_cycles;
      sink.stall_windows.push_back(window);
    end
  endfunction

  function string describe();
    return $sformatf("%s TREADY %0d/1000, %0d stalls of %0d cycles from %0d, across %0d periods", kind.name(),
                     ready_permille, stalls, stall_cycles, stall_start, across_periods);
  endfunction
endclass

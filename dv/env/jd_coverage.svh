// Verification plan cover points

class jd_coverage;
  typedef enum int {
    GaugeOne,
    GaugeShort,
    GaugeLong,
    GaugeMax
  } gauge_class_e;

  // Output mode by gauge length class by averaging, from the trace headers
  covergroup cg_output_mode with function sample(int mode, int gauge_class, int avg_log2);
    cp_mode: coverpoint mode {
      bins phase = {0};
      bins strain_rate = {1};
      bins raw = {2};
    }
    cp_gauge: coverpoint gauge_class {
      bins one = {GaugeOne};
      bins short_gauge = {GaugeShort};
      bins long_gauge = {GaugeLong};
      bins max_gauge = {GaugeMax};
    }
    cp_avg: coverpoint avg_log2 {
      bins avg[] = {[0:4]};
    }
    x_mode_gauge_avg: cross cp_mode, cp_gauge, cp_avg;
  endgroup

  // Trace selection classes, from the trace headers and the window length
  covergroup cg_selection with function sample(int first, int number, int step, bit reaches_end);
    cp_start: coverpoint first {
      bins first_bin = {0};
      bins later_bin = {[1:$]};
    }
    cp_count: coverpoint number {
      bins single = {1};
      bins part_beat = {[2:7]};
      bins whole_beats = {8, 16, 24, 32, 64, 128, 256, 512, 1024};
      bins longer = {[9:$]};
    }
    cp_stride: coverpoint step {
      bins unit = {1};
      bins small_stride = {[2:7]};
      bins large_stride = {[8:$]};
    }
    cp_reaches_end: coverpoint reaches_end {
      bins last_bin = {1};
    }
  endgroup

  // Trailer counts of a trace: streamer-invalidated (late) bins, faded bins and host loss
  covergroup cg_trailer with function sample(int stream_invalid, int faded, int host_lost);
    cp_late: coverpoint stream_invalid {
      bins none = {0};
      bins few = {[1:31]};
      bins many = {[32:$]};
    }
    cp_faded: coverpoint faded {
      bins none = {0};
      bins some = {[1:$]};
    }
    cp_host_lost: coverpoint host_lost {
      bins none = {0};
      bins some = {[1:$]};
    }
  endgroup

  // Servo states and transitions of the servo model. A transition is coded as 8 * from + to, with
  // literal bin values because Verilator faults on arithmetic in bin values.
  covergroup cg_servo_state with function sample(int state, int transition);
    cp_state: coverpoint state {
      bins off = {0};
      bins acq_wait = {1};
      bins acq_first = {2};
      bins acq_second = {3};
      bins step = {4};
      bins track = {5};
      bins locked = {6};
      bins holdover = {7};
    }
    cp_transition: coverpoint transition {
      bins off_to_acq_wait = {1};
      bins acq_wait_to_acq_first = {10};
      bins acq_first_to_acq_second = {19};
      bins acq_second_to_acq_wait = {25};
      bins acq_second_to_step = {28};
      bins step_to_track = {37};
      bins track_to_locked = {46};
      bins locked_to_track = {53};
      bins track_to_acq_first = {42};
      bins locked_to_acq_first = {50};
      bins track_to_holdover = {47};
      bins locked_to_holdover = {55};
      bins acquiring_to_holdover = {15, 31};
      bins holdover_to_acq_first = {58};
      bins acquiring_to_off = {8, 16, 24, 32};
      bins tracking_to_off = {40, 48, 56};
    }
  endgroup

  int last_servo_state;

  function new();
    cg_output_mode = new();
    cg_selection = new();
    cg_trailer = new();
    cg_servo_state = new();
    last_servo_state = -1;
  endfunction

  static function gauge_class_e gauge_class(int gauge);
    if (gauge == 1) return GaugeOne;
    if (gauge == 256) return GaugeMax;
    if (gauge < 16) return GaugeShort;
    return GaugeLong;
  endfunction

  // Sample one received trace
  function void trace(int mode, int gauge, int avg_log2, int start, int count, int stride, int win_length,
                      int stream_invalid, int faded, int host_lost);
    cg_output_mode.sample(mode, int'(gauge_class(gauge)), avg_log2);
    cg_selection.sample(start, count, stride, count > 0 && start + (count - 1) * stride == win_length - 1);
    cg_trailer.sample(stream_invalid, faded, host_lost);
  endfunction

  // Sample the servo model's state on every change
  function void servo_state(int state);
    if (state == last_servo_state) return;
    cg_servo_state.sample(state, last_servo_state < 0 ? -1 : last_servo_state * 8 + state);
    last_servo_state = state;
  endfunction
endclass

jd_coverage coverage_db;

// One collector per simulation, shared by every bench component
function automatic jd_coverage coverage();
  if (coverage_db == null) coverage_db = new();
  return coverage_db;
endfunction

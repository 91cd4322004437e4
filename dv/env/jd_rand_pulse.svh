// Random pulse configuration and the APPLY checks

class jd_apply_rules;
  localparam int unsigned ReasonPeriod = 1;
  localparam int unsigned ReasonWindow = 2;
  localparam int unsigned ReasonSelect = 4;
  localparam int unsigned ReasonRange = 8;

  // Lowest COMP_SHIFT of chirp mode, where the compressor's error bound starts
  localparam int unsigned MinCompShift = 16;

  // Reason bits of APPLY_STATUS that a shadow set must get, computed apart from any constraint
  // A trace count of 0 is taken as written to TRACE_COUNT, not as the environment's whole-window default.
  static function int unsigned reasons(jd_pulse_cfg cfg);
    int unsigned mask = 0;
    longint period = longint'(cfg.period_ns);
    longint length = longint'(cfg.win_length);
    longint last;
    if (period < 10000 || period < longint'(cfg.round_trip_ns)) mask |= ReasonPeriod;
    if (length < 32 || length > 131072 || length % 32 != 0) mask |= ReasonWindow;
    if (!cfg.chirp && (longint'(cfg.win_offset) + 4 * length + 4) * 15 > 16 * period) mask |= ReasonWindow;

    // Chirp mode fits the look-ahead and one hop of margin in the period instead
    if (cfg.chirp && (longint'(cfg.win_offset) + 4 * (length + longint'(cfg.comp_bins) + 512) + 4) * 15 > 16 * period)
      mask |= ReasonWindow;
    last = longint'(cfg.trace_start) + (longint'(cfg.trace_count) - 1) * longint'(cfg.trace_stride);
    if (cfg.trace_count < 1 || cfg.trace_stride < 1 || last >= length) mask |= ReasonSelect;
    if (cfg.gauge < 1 || cfg.gauge > 256 || (cfg.hp_k != 0 && (cfg.hp_k < 4 || cfg.hp_k > 16)) ||
        cfg.out_mode > 2 || cfg.avg_log2 > 4 || cfg.gate_bins < 43 || cfg.gate_bins > 854)
      mask |= ReasonRange;
    if (cfg.chirp && !chirp_fields_legal(cfg)) mask |= ReasonRange;
    return mask;
  endfunction

  // Chirp lengths, compressor shift, and a sweep that starts and ends within 100 MHz of the carrier
  static function bit chirp_fields_legal(jd_pulse_cfg cfg);
    longint sweep_end = 64 * longint'(cfg.chirp_f0) + longint'(cfg.chirp_rate) * longint'(cfg.chirp_bins);
    longint limit = 64'h1800_0000;
    if (cfg.chirp_bins < 16 || cfg.chirp_bins > 512 || cfg.comp_bins < 16 || cfg.comp_bins > 512) return 0;
    if (cfg.comp_shift < MinCompShift || cfg.comp_shift > 31) return 0;
    if (longint'(cfg.chirp_f0) > limit || longint'(cfg.chirp_f0) < -limit) return 0;
    return sweep_end <= 64 * limit && sweep_end >= -64 * limit;
  endfunction
endclass

class jd_rand_pulse_cfg;
  typedef enum bit [3:0] {
    RuleNone,
    RulePeriodMin,
    RuleRoundTrip,
    RuleWindowFit,
    RuleLengthStep,
    RuleLengthRange,
    RuleCountZero,
    RuleStrideZero,
    RuleSelectPast,
    RuleGauge,
    RuleHighPass,
    RuleOutMode,
    RuleAverage,
    RuleGate
  } rule_e;

  typedef enum bit [1:0] {
    SelectAny,
    SelectOne,
    SelectFull,
    SelectStrided
  } select_e;

  rand bit [23:0] period_ns;
  rand bit [31:0] period_frac;
  rand bit [23:0] round_trip_ns;
  rand bit [21:0] win_offset;
  rand bit [17:0] win_length;
  rand bit [8:0] gauge;
  rand bit [4:0] hp_k;
  rand bit [1:0] out_mode;
  rand bit [2:0] avg_log2;
  rand bit [4:0] out_shift;
  rand bit [17:0] trace_start;
  rand bit [17:0] trace_count;
  rand bit [17:0] trace_stride;
  rand bit [9:0] gate_bins;
  rand select_e select;

  // The one check that an illegal draw breaks, RuleNone for a legal set
  rand rule_e broken;

  bit illegal_mode;

  // Name under which the draws are counted
  string name = "pulse_cfg";

  // Bounds of the testbench scene, applied to legal draws while c_scene is on
  int unsigned scene_max_period_ns = 24000;
  int unsigned scene_max_length = 2560;
  int unsigned scene_min_offset = 64;
  int unsigned scene_max_offset = 1024;

  constraint c_legal {broken == RuleNone;}

  // Set to choose the rule that an illegal draw breaks, RuleNone to draw it
  rule_e forced_rule = RuleNone;

  constraint c_illegal {
    broken != RuleNone;
    forced_rule != RuleNone -> broken == forced_rule;
  }

  // Period check
  constraint c_period {
    broken != RulePeriodMin -> period_ns >= 10000;
    broken == RulePeriodMin -> period_ns < 10000;
    broken != RuleRoundTrip -> round_trip_ns <= period_ns;
    broken == RuleRoundTrip -> round_trip_ns > period_ns;
  }

  // Window check
  constraint c_window {
    broken != RuleLengthStep -> win_length[4:0] == 0;
    broken == RuleLengthStep -> win_length[4:0] != 0 && win_length > 32 && win_length < 131072;
    broken != RuleLengthRange -> win_length inside {[32 : 131072]};
    broken == RuleLengthRange -> win_length > 131072;
    broken != RuleWindowFit -> (40'(win_offset) + 40'(win_length) * 4 + 4) * 15 <= 40'(period_ns) * 16;
    broken == RuleWindowFit -> (40'(win_offset) + 40'(win_length) * 4 + 4) * 15 > 40'(period_ns) * 16;
  }

  // Trace selection check
  constraint c_select {
    broken != RuleCountZero -> trace_count >= 1;
    broken == RuleCountZero -> trace_count == 0 && trace_start < win_length;
    broken != RuleStrideZero -> trace_stride >= 1;
    broken == RuleStrideZero -> trace_stride == 0 && trace_start < win_length;
    (broken != RuleSelectPast && trace_count >= 1) ->
        40'(trace_start) + 40'(trace_count - 1) * 40'(trace_stride) < 40'(win_length);
    broken == RuleSelectPast -> 40'(trace_start) + 40'(trace_count - 1) * 40'(trace_stride) >= 40'(win_length);
  }

  // Field range check
  constraint c_range {
    broken != RuleGauge -> gauge inside {[1 : 256]};
    broken == RuleGauge -> !(gauge inside {[1 : 256]});
    broken != RuleHighPass -> hp_k inside {0, [4 : 16]};
    broken == RuleHighPass -> !(hp_k inside {0, [4 : 16]});
    broken != RuleOutMode -> out_mode <= 2;
    broken == RuleOutMode -> out_mode == 3;
    broken != RuleAverage -> avg_log2 <= 4;
    broken == RuleAverage -> avg_log2 > 4;
    broken != RuleGate -> gate_bins inside {[43 : 854]};
    broken == RuleGate -> !(gate_bins inside {[43 : 854]});
  }

  // Selection shapes, so that single samples, whole windows and strides are all drawn
  constraint c_shape {
    select dist {
      SelectAny := 4,
      SelectOne := 1,
      SelectFull := 1,
      SelectStrided := 3
    };
    (broken == RuleNone && select == SelectOne) -> trace_count == 1;
    (broken == RuleNone && select == SelectFull) -> trace_start == 0 && trace_stride == 1 && trace_count == win_length;
    (broken == RuleNone && select == SelectStrided) -> trace_stride > 1 && trace_count > 1;
  }

  // Weight the corners through free picks, because a weighted bucket that meets another constraint fails the draw
  rand bit [2:0] gauge_pick;
  rand bit [2:0] filter_pick;
  rand bit [2:0] average_pick;
  rand bit [2:0] stride_pick;
  rand bit [2:0] period_pick;

  // Clear to keep the corners of period and window out of a draw whose geometry is held
  bit geometry_free = 1;

  constraint c_corners {
    gauge_pick dist {
      0 := 1,
      1 := 2,
      [2 : 7] :/ 5
    };
    filter_pick dist {
      0 := 3,
      1 := 1,
      2 := 2,
      [3 : 7] :/ 3
    };
    average_pick dist {
      0 := 2,
      1 := 2,
      [2 : 7] :/ 3
    };
    stride_pick dist {
      0 := 3,
      [1 : 3] :/ 4,
      4 := 1,
      [5 : 7] :/ 1
    };
    period_pick dist {
      0 := 1,
      1 := 1,
      2 := 1,
      [3 : 7] :/ 3
    };
    (broken == RuleNone && gauge_pick == 0) -> gauge == 1;
    (broken == RuleNone && gauge_pick == 1) -> gauge == 256;
    (broken == RuleNone && filter_pick == 0) -> hp_k == 0;
    (broken == RuleNone && filter_pick == 1) -> hp_k == 4;
    (broken == RuleNone && filter_pick == 2) -> hp_k == 16;
    (broken == RuleNone && average_pick == 0) -> avg_log2 == 0;
    (broken == RuleNone && average_pick == 1) -> avg_log2 == 4;
    (broken == RuleNone && select == SelectAny && stride_pick == 0) -> trace_stride == 1;
    (broken == RuleNone && select != SelectFull && select != SelectOne && stride_pick inside {[1 : 3]}) ->
        trace_stride inside {[2 : 16]};
    (broken == RuleNone && select != SelectFull && select != SelectOne && stride_pick == 4) -> trace_stride > 16;
    (broken == RuleNone && geometry_free && period_pick == 0) -> period_ns == 10000;
    (broken == RuleNone && geometry_free && period_pick == 1) -> round_trip_ns == period_ns;
    (broken == RuleNone && geometry_free && period_pick == 2) ->
        (40'(win_offset) + 40'(win_length) * 4 + 4) * 15 > 40'(period_ns) * 16 - 16;
  }

  // Keep legal draws inside what one pulse of the testbench can afford
  constraint c_scene {
    broken == RuleNone -> period_ns <= scene_max_period_ns;
    broken == RuleNone -> win_length <= scene_max_length;
    broken == RuleNone -> win_offset inside {[scene_min_offset : scene_max_offset]};
    (broken == RuleNone && geometry_free) -> 40'(round_trip_ns) * 2 >= 40'(period_ns);
  }

  constraint c_rule {broken <= RuleGate;}

  // Start legal with the scene bounds; a rejection test switches c_legal off and c_illegal on
  function new();
    c_illegal.constraint_mode(0);
  endfunction

  function void set_illegal(bit on);
    illegal_mode = on;
    c_legal.constraint_mode(!on);
    c_illegal.constraint_mode(on);
  endfunction

  // Reason bit that the broken rule must raise
  function int unsigned expected_reasons();
    case (broken)
      RuleNone: return 0;
      RulePeriodMin, RuleRoundTrip: return jd_apply_rules::ReasonPeriod;
      RuleWindowFit, RuleLengthStep, RuleLengthRange: return jd_apply_rules::ReasonWindow;
      RuleCountZero, RuleStrideZero, RuleSelectPast: return jd_apply_rules::ReasonSelect;
      default: return jd_apply_rules::ReasonRange;
    endcase
  endfunction

  // Configuration of the drawn fields on top of a base set
  function jd_pulse_cfg to_cfg(jd_pulse_cfg base);
    jd_pulse_cfg cfg = base.copy();
    cfg.period_ns = period_ns;
    cfg.period_frac = period_frac;
    cfg.round_trip_ns = round_trip_ns;
    cfg.win_offset = win_offset;
    cfg.win_length = win_length;
    cfg.gauge = gauge;
    cfg.hp_k = hp_k;
    cfg.out_mode = out_mode;
    cfg.avg_log2 = avg_log2;
    cfg.out_shift = out_shift;
    cfg.trace_start = trace_start;
    cfg.trace_count = trace_count;
    cfg.trace_stride = trace_stride;
    cfg.gate_bins = gate_bins;
    return cfg;
  endfunction

  // Hold the fields of a base set that the caller does not want drawn
  function void hold_geometry(jd_pulse_cfg base);
    period_ns = 24'(base.period_ns);
    period_frac = base.period_frac;
    round_trip_ns = 24'(base.round_trip_ns);
    win_offset = 22'(base.win_offset);
    win_length = 18'(base.win_length);
    gate_bins = 10'(base.gate_bins);
    period_ns.rand_mode(0);
    period_frac.rand_mode(0);
    round_trip_ns.rand_mode(0);
    win_offset.rand_mode(0);
    win_length.rand_mode(0);
    gate_bins.rand_mode(0);
    geometry_free = 0;
  endfunction

  // Hold the launch gate, which the synthesizer's pulse shape follows
  function void hold_gate(int unsigned gate);
    gate_bins = 10'(gate);
    gate_bins.rand_mode(0);
  endfunction

  // Draw, check the result against the rules and count its corners
  function bit draw(jd_pulse_cfg base, output jd_pulse_cfg cfg);
    int unsigned got;
    string kind = illegal_mode ? {name, "_illegal"} : name;
    if (!randomize()) begin
      jd_rand_stats::fail({kind, ": randomize() failed"});
      cfg = null;
      return 0;
    end
    cfg = to_cfg(base);
    got = jd_apply_rules::reasons(cfg);
    if (got != expected_reasons())
      jd_rand_stats::fail($sformatf("%s: rule %s gives reasons %04b, expected %04b: %s", kind, broken.name(), got,
                                    expected_reasons(), describe()));
    jd_rand_stats::note(kind);
    if (broken != RuleNone) begin
      jd_rand_stats::note({kind, " ", broken.name()});
      return 1;
    end
    jd_rand_stats::note({kind, " stride > 1"}, trace_stride > 1);
    jd_rand_stats::note({kind, " count = 1"}, trace_count == 1);
    jd_rand_stats::note({kind, " whole window"}, trace_count == win_length);
    jd_rand_stats::note({kind, " last bin selected"},
                        longint'(trace_start) + longint'(trace_count - 1) * longint'(trace_stride) ==
                        longint'(win_length) - 1);
    jd_rand_stats::note({kind, " gauge 1"}, gauge == 1);
    jd_rand_stats::note({kind, " gauge 256"}, gauge == 256);
    jd_rand_stats::note({kind, " k bypass"}, hp_k == 0);
    jd_rand_stats::note({kind, " k = 4"}, hp_k == 4);
    jd_rand_stats::note({kind, " k = 16"}, hp_k == 16);
    jd_rand_stats::note({kind, " averaging 16"}, avg_log2 == 4);
    jd_rand_stats::note({kind, " averaging 1"}, avg_log2 == 0);
    jd_rand_stats::note({kind, " mode phase"}, out_mode == 0);
    jd_rand_stats::note({kind, " mode strain rate"}, out_mode == 1);
    jd_rand_stats::note({kind, " mode differential"}, out_mode == 2);
    jd_rand_stats::note({kind, " period 10 us"}, period_ns == 10000);
    jd_rand_stats::note({kind, " period = round trip"}, period_ns == round_trip_ns);
    jd_rand_stats::note({kind, " window fits exactly"},
                        (longint'(win_offset) + 4 * longint'(win_length) + 4) * 15 > 16 * longint'(period_ns) - 16);
    return 1;
  endfunction

  function string describe();
    return $sformatf({"period %0d ns + %0d/2^32, round trip %0d, window %0d + %0d bins, gauge %0d, k %0d, mode %0d,",
                      " avg 2^%0d, shift %0d, select %0d + %0d x %0d, gate %0d"},
                     period_ns, period_frac, round_trip_ns, win_offset, win_length, gauge, hp_k, out_mode, avg_log2,
                     out_shift, trace_start, trace_count, trace_stride, gate_bins);
  endfunction
endclass

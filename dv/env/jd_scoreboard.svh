// Trace scoreboard

class jd_scoreboard;
  int unsigned errors;
  int unsigned traces_checked;
  longint unsigned samples_checked;
  longint unsigned samples_dont_care;
  longint unsigned samples_lost;
  real sum_sq_err;
  longint unsigned valid_compared;
  int max_abs_err;
  bit quiet_samples;

  function void error(string msg);
    errors++;
    if (errors <= 30) $display("[scoreboard] ERROR: %s", msg);
  endfunction

  // Compare one received trace with its expected content
  function void compare(jd_trace tr, jd_expected exp, longint pulse_index, int unsigned align,
                        bit check_align = 1);
    jd_pulse_cfg cfg = exp.cfg;
    int unsigned length = exp.sel.size();
    int unsigned lost_lanes = 0;
    int unsigned invalid_beat_lanes = 0;
    int unsigned sample_errors = 0;
    string who = $sformatf("pulse %0d", pulse_index);
    traces_checked++;
    coverage().trace(tr.out_mode, tr.gauge, tr.avg_log2, tr.start, tr.count, tr.stride, cfg.win_length,
                     tr.stream_invalid, tr.faded, tr.host_lost);

    // Header fields
    if (tr.pulse_index != pulse_index) error($sformatf("%s: header pulse index %0d", who, tr.pulse_index));
    if (tr.flags[3] != exp.reinit) error($sformatf("%s: reinit flag %0d, expected %0d", who, tr.flags[3], exp.reinit));

    // Expect locked, holdover and reference lost at 0, because no run that scores traces here has its loop locked
    // or in holdover. The servo runs compare these flags with the servo model.
    if (tr.flags[2:0] != 3'b000)
      error($sformatf("%s: locked, holdover, reference lost flags %03b, expected 000", who, tr.flags[2:0]));
    if (tr.flags[7:5] != 3'b000) error($sformatf("%s: reserved flag bits %03b, expected 000", who, tr.flags[7:5]));

    // Skip the high-pass reset flag of a reinitialized pulse, which the specification leaves open
    if (!exp.reinit && tr.flags[4] != exp.hp_reset)
      error($sformatf("%s: high-pass reset flag %0d, expected %0d", who, tr.flags[4], exp.hp_reset));
    if (check_align && tr.align != align) error($sformatf("%s: alignment phase %0d, expected %0d", who, tr.align, align));
    if (tr.out_mode != cfg.out_mode || tr.avg_log2 != cfg.avg_log2 || tr.hp_k != cfg.hp_k ||
        tr.gauge != cfg.gauge || tr.win_offset != cfg.win_offset || tr.win_length != cfg.win_length)
      error($sformatf("%s: header configuration mode %0d avg %0d k %0d L %0d offset %0d length %0d, expected %s",
                      who, tr.out_mode, tr.avg_log2, tr.hp_k, tr.gauge, tr.win_offset, tr.win_length,
                      cfg.describe()));
    if (tr.start != cfg.trace_start || tr.stride != cfg.trace_stride)
      error($sformatf("%s: header selection start %0d stride %0d, expected %0d and %0d", who, tr.start, tr.stride,
                      cfg.trace_start, cfg.trace_stride));
    if (tr.chirp != cfg.header_chirp())
      error($sformatf("%s: header chirp fields 0x%06h, expected 0x%06h", who, tr.chirp, cfg.header_chirp()));
    if (tr.count != length || tr.samples.size() != length) begin
      error($sformatf("%s: %0d samples, expected %0d", who, tr.samples.size(), length));
      return;
    end

    // Samples, with host loss allowed as whole beats of the invalid code
    for (int beat = 0; beat * 8 < int'(length); beat++) begin
      int lanes = (int'(length) - beat * 8 > 8) ? 8 : int'(length) - beat * 8;
      bit all_invalid = 1;
      bit lost = 0;
      for (int lane = 0; lane < lanes; lane++) begin
        if (tr.samples[beat*8+lane] != -32768) all_invalid = 0;
      end
      for (int lane = 0; lane < lanes; lane++) begin
        int i = beat * 8 + lane;
        int b = int'(exp.sel[i]);
        int got = tr.samples[i];
        int want;
        if (b >= int'(cfg.win_length)) begin
          error($sformatf("%s sample %0d: bin %0d outside the window", who, i, b));
          continue;
        end
        want = exp.value[b];
        samples_checked++;
        if (exp.dont_care[b]) begin
          samples_dont_care++;
          continue;
        end
        if (want == -32768) begin
          if (got != -32768) begin
            sample_errors++;
            if (sample_errors <= 5) error($sformatf("%s bin %0d: %0d, expected the invalid code", who, b, got));
          end
        end else if (got == -32768) begin
          if (all_invalid && tr.host_lost != 0) begin
            lost = 1;
          end else begin
            sample_errors++;
            if (sample_errors <= 5) error($sformatf("%s bin %0d: invalid code, expected %0d", who, b, want));
          end
        end else begin
          int diff = got - want;
          if (diff < 0) diff = -diff;
          sum_sq_err += real'(diff) * real'(diff);
          valid_compared++;
          if (diff > max_abs_err) max_abs_err = diff;
          if (diff > exp.tolerance[b]) begin
            sample_errors++;
            if (sample_errors <= 5)
              error($sformatf("%s bin %0d: %0d, expected %0d within %0d", who, b, got, want, exp.tolerance[b]));
          end
        end
      end
      if (lost) lost_lanes += lanes;
      if (all_invalid) invalid_beat_lanes += lanes;
    end
    if (sample_errors > 5) error($sformatf("%s: %0d sample mismatches in all", who, sample_errors));
    samples_lost += tr.host_lost;
    if (tr.host_lost < lost_lanes || tr.host_lost > invalid_beat_lanes)
      error($sformatf("%s: trailer lost count %0d, lost beats hold %0d to %0d samples", who, tr.host_lost,
                      lost_lanes, invalid_beat_lanes));

    // Trailer counts
    if (tr.stream_invalid != exp.stream_invalid)
      error($sformatf("%s: streamer-invalidated %0d, expected %0d", who, tr.stream_invalid, exp.stream_invalid));
    if (!in_slack(tr.other_invalid, exp.other_invalid, exp.invalid_slack))
      error($sformatf("%s: other invalid %0d, expected %0d (slack %0d)", who, tr.other_invalid,
                      exp.other_invalid, exp.invalid_slack));
    if (!in_slack(tr.faded, exp.faded, exp.faded_slack))
      error($sformatf("%s: faded %0d, expected %0d (slack %0d)", who, tr.faded, exp.faded, exp.faded_slack));
    if (!in_slack(tr.ovr, exp.ovr, exp.ovr_slack))
      error($sformatf("%s: overranged %0d, expected %0d (slack %0d)", who, tr.ovr, exp.ovr, exp.ovr_slack));
  endfunction

  static function bit in_slack(int unsigned got, int unsigned want, int unsigned slack);
    return int'(got) >= int'(want) - int'(slack) && int'(got) <= int'(want) + int'(slack);
  endfunction
endclass

// Gauge filter model

// Demodulator output of one bin, as the gauge filter receives it
typedef struct {
  bit hit;
  bit faded;
  int step;
  int unsigned phase;
  int y_old;
} jd_gauge_in_t;

// Expected results of one pulse
class jd_gauge_pulse;
  jd_pulse_cfg cfg;
  bit reinit;
  bit hp_reset;
  int value[];
  bit stream_invalid[];
  bit edge_invalid[];
  bit pair_good[];
  longint w[];
  int hp[];
  int unsigned stream_count;
  int unsigned other_count;
  int unsigned faded_count;
endclass

class jd_gauge_model;
  localparam longint HpMax = (longint'(1) << 29) - 1;
  localparam longint HpMin = -(longint'(1) << 29);

  static function longint sat30(longint value);
    if (value > HpMax) return HpMax;
    if (value < HpMin) return HpMin;
    return value;
  endfunction

  // Round half up, then shift right by h
  static function longint round_shift(longint value, int unsigned h);
    if (h == 0) return value;
    return (value + (longint'(1) << (h - 1))) >>> h;
  endfunction

  // Leak of one high-pass update, rounded to nearest with ties up
  static function longint leak(longint u, int unsigned k);
    if (k == 0) return 0;
    return round_shift(u, k);
  endfunction

  // Run one pulse through the gauge pair, high-pass, average and scaling
  static function jd_gauge_pulse run(jd_pulse_cfg cfg, bit reinit, bit hp_reset, ref jd_gauge_in_t in[]);
    jd_gauge_pulse exp = new();
    int length = in.size();
    int gauge = int'(cfg.gauge);
    int navg = 1 << cfg.avg_log2;
    int unsigned h = cfg.avg_log2 + cfg.out_shift;
    exp.cfg = cfg;
    exp.reinit = reinit;
    exp.hp_reset = hp_reset;
    exp.value = new[length];
    exp.stream_invalid = new[length];
    exp.edge_invalid = new[length];
    exp.pair_good = new[length];
    exp.w = new[length];
    exp.hp = new[length];

    // Pair, high-pass and output word
    for (int b = 0; b < length; b++) begin
      bit good_b = in[b].hit && !in[b].faded;
      longint y0 = hp_reset ? 0 : longint'(in[b].y_old);
      exp.pair_good[b] = b >= gauge && good_b && in[b-gauge].hit && !in[b-gauge].faded;
      if (exp.pair_good[b]) begin
        longint delta = longint'(in[b].step) - longint'(in[b-gauge].step);
        longint x = longint'(int'(in[b].phase - in[b-gauge].phase));
        longint u = y0 + delta * 256;
        longint v = u - leak(u, cfg.hp_k);
        longint y = sat30(v);
        exp.hp[b] = int'(y);
        case (cfg.out_mode)
          0: exp.w[b] = y;
          1: exp.w[b] = v - y0;
          default: exp.w[b] = x;
        endcase
      end else begin
        exp.hp[b] = in[b].hit ? int'(y0) : 0;
        exp.w[b] = 0;
      end
    end

    // Average, scale and classify
    for (int b = 0; b < length; b++) begin
      bit valid = b >= navg - 1;
      longint sum = 0;
      for (int i = 0; i < navg && b - i >= 0; i++) begin
        if (!exp.pair_good[b-i]) valid = 0;
        sum += exp.w[b-i];
      end
      if (valid) begin
        longint r = round_shift(sum, h);
        if (r > 32767) r = 32767;
        if (r < -32767) r = -32767;
        exp.value[b] = int'(r);
      end else begin
        exp.value[b] = -32768;
      end
      exp.stream_invalid[b] = !reinit && !in[b].hit;
      exp.edge_invalid[b] = !valid && !exp.stream_invalid[b];
      if (exp.stream_invalid[b]) exp.stream_count++;
      if (exp.edge_invalid[b]) exp.other_count++;
      if (in[b].hit && in[b].faded) exp.faded_count++;
    end
    return exp;
  endfunction
endclass

// Continuous carrier at the IF, identical in every pulse
class jd_tone_source;
  real amplitude_x = 2000.0;
  real amplitude_y = 1200.0;
  real phase_x = 0.4;
  real phase_y = 1.9;

  // Codes of both channels at core-port position q
  function void sample(longint q, output logic signed [AdcWidth-1:0] x, output logic signed [AdcWidth-1:0] y);
    real arg = 6.283185307179586 * real'(q % 64) * 3.0 / 64.0;
    x = AdcWidth'($rtoi($floor(amplitude_x * $cos(arg + phase_x) + 0.5)));
    y = AdcWidth'($rtoi($floor(amplitude_y * $cos(arg + phase_y) + 0.5)));
  endfunction
endclass

// Transmitted waveform reference model

typedef class jd_front_model;
typedef class jd_pulse_cfg;

class jd_dac_model;
  // One launch's waveform on the port timeline, in serializer bins
  typedef struct {
    longint origin;
    longint length;
    bit chirp;
    int f0;
    int rate;
    int unsigned amp;
  } pulse_t;

  // Phase accumulator of the sample path, which holds every increment load since reset
  jd_front_model front;

  function new(jd_front_model front);
    this.front = front;
  endfunction

  // Waveform of a launch whose gate edge reaches the serializer pin at a pin position: its origin Q on the
  // port timeline is that position less the DAC's own latency
  static function pulse_t launch(jd_pulse_cfg cfg, longint pin_edge, int unsigned dac_latency);
    pulse_t pulse;
    pulse.origin = pin_edge - 4 * longint'(dac_latency);
    pulse.length = longint'(cfg.gate_width());
    pulse.chirp = cfg.chirp;
    pulse.f0 = cfg.chirp_f0;
    pulse.rate = cfg.chirp_rate;
    pulse.amp = cfg.dac_amp;
    return pulse;
  endfunction

  static function bit covers(pulse_t pulse, longint c, int unsigned lane);
    longint s = 8 * c + 4 * longint'(lane);
    return s >= pulse.origin && s < pulse.origin + pulse.length;
  endfunction

  // Carrier and chirp phase of lane i in port cycle c, in cycles modulo one. The sum is formed exactly in units
  // of 2^-45 cycles, because the square term needs up to 57 bits.
  function real phase(pulse_t pulse, longint c, int unsigned lane);
    logic signed [127:0] quarter, total;
    int unsigned theta;
    front.follow_reset();
    theta = front.nco_phase(c - longint'(jd_pkg::ChirpNcoLag), lane);
    total = 128'(theta) <<< 13;
    if (pulse.chirp) begin
      quarter = 128'(8 * c + 4 * longint'(lane) - pulse.origin);
      total += (128'(signed'(pulse.f0)) * quarter) <<< 11;
      total += 128'(signed'(pulse.rate)) * quarter * quarter;
    end
    total &= (128'(1) <<< 45) - 1;
    return real'(longint'(total)) / 35184372088832.0;
  endfunction

  // Float64 sample before rounding, 0 outside the pulse
  function real value(pulse_t pulse, longint c, int unsigned lane);
    if (!covers(pulse, c, lane)) return 0.0;
    return real'(pulse.amp) * $cos(6.283185307179586 * phase(pulse, c, lane));
  endfunction

  function int expected(pulse_t pulse, longint c, int unsigned lane);
    real v = value(pulse, c, lane);
    return int'($floor(v + 0.5));
  endfunction
endclass

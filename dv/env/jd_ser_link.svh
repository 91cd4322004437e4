// Serializer and deserializer models of the timing pins

class jd_ser_decoder;
  typedef struct {
    longint rise;
    longint fall;
  } pulse_t;

  // External serializer latency in serializer bins
  int unsigned latency;
  pulse_t pulses[$];
  longint rises[$];
  longint open_rise;
  bit level;
  bit in_pulse;

  function new(int unsigned latency_bins);
    latency = latency_bins;
    level = 0;
    in_pulse = 0;
  endfunction

  function void reset();
    level = 0;
    in_pulse = 0;
  endfunction

  // Record edges of the word leaving the core at this cycle, at pin positions
  function void tick(logic [SerBins-1:0] word, longint unsigned cycle);
    for (int j = 0; j < SerBins; j++) begin
      longint pos = longint'(cycle) * SerBins + j + latency;
      if (word[j] && !level) begin
        open_rise = pos;
        rises.push_back(pos);
        in_pulse = 1;
      end else if (!word[j] && level && in_pulse) begin
        pulse_t pulse;
        pulse.rise = open_rise;
        pulse.fall = pos;
        pulses.push_back(pulse);
        in_pulse = 0;
      end
      level = word[j];
    end
  endfunction
endclass

class jd_pps_source;
  // External deserializer latency in serializer bins
  int unsigned latency;
  real first_edge;
  real interval_bins;
  int unsigned width_bins = 64;
  bit enabled;

  function new(int unsigned latency_bins);
    latency = latency_bins;
    enabled = 0;
    first_edge = 0.0;
    interval_bins = 4266666.666666667;
  endfunction

  // Pin level of the reference at position pos
  local function bit level(longint pos);
    real rel;
    longint k;
    if (!enabled || real'(pos) < first_edge) return 0;
    rel = real'(pos) - first_edge;
    k = longint'($floor(rel / interval_bins));
    return (rel - real'(k) * interval_bins) < real'(width_bins);
  endfunction

  // Word seen by the core at this cycle
  function logic [SerBins-1:0] word(longint unsigned cycle);
    logic [SerBins-1:0] value;
    for (int j = 0; j < SerBins; j++)
      value[j] = level(longint'(cycle) * SerBins + j - latency);
    return value;
  endfunction
endclass

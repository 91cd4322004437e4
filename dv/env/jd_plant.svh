// Timing plant of the PPS servo

// Positions are counted in serializer bins of the core clock from the bench's cycle 0, and true time is in ns
// from the same instant. A pin bin b covers positions b to b + 1, a deserializer samples the pin at the start
// of its bin and a serializer drives its bin from the start.

// VCXO with its DAC, in the core clock's frame
class jd_vcxo;
  // Nominal bin of 1.875 ns / 8
  localparam real BinNs = 0.234375;

  real bin_ns;
  real offset;
  real slope;
  int unsigned center;
  real walk_sigma;
  real walk;
  int unsigned dac;
  real freq;
  real seg_pos;
  real seg_true;
  jd_rng rng;

  // Start at mid-scale because the DAC powers up there
  function new(longint unsigned seed, real offset, real slope_per_lsb, int unsigned center_word,
               real walk_sigma);
    rng = new(seed);
    bin_ns = BinNs;
    this.offset = offset;
    slope = slope_per_lsb;
    center = center_word;
    this.walk_sigma = walk_sigma;
    walk = 0.0;
    dac = center_word;
    seg_pos = 0.0;
    seg_true = 0.0;
    freq = offset;
  endfunction

  function real true_at(real pos);
    return seg_true + (pos - seg_pos) * bin_ns / (1.0 + freq);
  endfunction

  function real pos_at(real true_ns);
    return seg_pos + (true_ns - seg_true) * (1.0 + freq) / bin_ns;
  endfunction

  // Start a new segment at pos with the current tuning
  local function void retune(real pos);
    seg_true = true_at(pos);
    seg_pos = pos;
    freq = offset + slope * (real'(dac) - real'(center)) + walk;
  endfunction

  function void set_dac(int unsigned word, real pos);
    dac = word;
    retune(pos);
  endfunction

  // Draw one step of the random walk
  function void walk_step(real pos);
    walk += walk_sigma * rng.gauss();
    retune(pos);
  endfunction

  // Step the free-running offset, as a temperature step would
  function void shift_offset(real delta, real pos);
    offset += delta;
    retune(pos);
  endfunction

  // Fractional frequency that a DAC word would give now
  function real freq_for(int unsigned word);
    return offset + slope * (real'(word) - real'(center)) + walk;
  endfunction
endclass

// DAC receiver: 24-bit frames, MSB first, sampled on the falling SCLK edge while SYNC_N is low
class jd_dac_receiver;
  bit last_sclk;
  bit in_frame;
  logic [23:0] shift;
  int bits;
  longint last_edge;
  int half_min;
  int half_max;
  int frames;
  int bad_frames;
  longint start_cycle;

  function new();
    last_sclk = 0;
    in_frame = 0;
    bits = 0;
    frames = 0;
    bad_frames = 0;
    last_edge = -1;
  endfunction

  // Take the pins of one cycle; returns 1 with the word when a frame ends
  function bit sample(longint cycle, logic sclk, logic sync_n, logic sdin, output logic [19:0] word);
    bit done = 0;
    word = '0;
    if (!in_frame && sync_n === 1'b0) begin
      in_frame = 1;
      bits = 0;
      shift = '0;
      half_min = 1 << 30;
      half_max = 0;
      last_edge = -1;
      start_cycle = cycle;
    end
    if (in_frame && sclk !== last_sclk) begin
      if (last_edge >= 0) begin
        int half = int'(cycle - last_edge);
        if (half < half_min) half_min = half;
        if (half > half_max) half_max = half;
      end
      last_edge = cycle;
      if (last_sclk && !sclk && sync_n === 1'b0) begin
        shift = {shift[22:0], sdin};
        bits++;
      end
    end
    if (in_frame && sync_n === 1'b1) begin
      in_frame = 0;
      frames++;
      if (bits != 24 || shift[23:20] != 4'h0) bad_frames++;
      else begin
        word = shift[19:0];
        done = 1;
      end
    end
    last_sclk = sclk;
    return done;
  endfunction
endclass

// Reference PPS in true time with its deserializer
class jd_ref_pps;
  typedef struct {
    real start_ns;
    real width_ns;
  } pulse_t;

  real phase_ns;
  real interval_ns;
  real width_ns;
  int unsigned latency;
  bit enabled;
  int next_index;
  pulse_t queue[$];

  // Directed changes, keyed by the index of the nominal edge
  bit skip[int];
  real move_ns[int];
  real extra_after_ns[int];
  real extra_width_ns[int];
  real width_at[int];
  int lost_from;
  int lost_to;

  // Pin bins of the pulse at the head of the queue
  bit head_valid;
  longint first_high;
  longint first_low;

  // Pin bins of every rising edge sent, and of each finished pulse's edge and end
  longint edge_bins[$];
  longint done_high[$];
  longint done_low[$];

  function new(real phase_ns, real interval_ns, real width_ns, int unsigned latency_bins);
    this.phase_ns = phase_ns;
    this.interval_ns = interval_ns;
    this.width_ns = width_ns;
    latency = latency_bins;
    enabled = 1;
    next_index = 0;
    lost_from = -1;
    lost_to = -1;
    head_valid = 0;
  endfunction

  function real nominal(int k);
    return phase_ns + real'(k) * interval_ns;
  endfunction

  // Queue the pulses of the next nominal edge
  local function void generate_next();
    int k = next_index++;
    pulse_t pulse;
    if (!skip.exists(k) && !(k >= lost_from && k <= lost_to)) begin
      pulse.start_ns = nominal(k) + (move_ns.exists(k) ? move_ns[k] : 0.0);
      pulse.width_ns = width_at.exists(k) ? width_at[k] : width_ns;
      queue.push_back(pulse);
    end
    if (extra_after_ns.exists(k)) begin
      pulse.start_ns = nominal(k) + extra_after_ns[k];
      pulse.width_ns = extra_width_ns[k];
      queue.push_back(pulse);
    end
  endfunction

  // Map the head pulse onto pin bins with the current tuning
  function void place(jd_vcxo vcxo);
    while (queue.size() == 0) generate_next();
    first_high = longint'($ceil(vcxo.pos_at(queue[0].start_ns)));
    first_low = longint'($ceil(vcxo.pos_at(queue[0].start_ns + queue[0].width_ns)));
    if (first_low <= first_high) first_low = first_high + 1;
    head_valid = 1;
  endfunction

  // Word seen by the core in this cycle
  function logic [7:0] word(longint cycle, jd_vcxo vcxo);
    logic [7:0] value = '0;
    longint base = 8 * cycle - longint'(latency);
    if (!enabled) return '0;
    if (!head_valid) place(vcxo);
    if (base + 7 < first_high) return '0;
    for (int j = 0; j < 8; j++) begin
      longint b = base + j;
      if (b >= first_low) begin
        done_high.push_back(first_high);
        done_low.push_back(first_low);
        void'(queue.pop_front());
        place(vcxo);
      end
      if (b == first_high) edge_bins.push_back(b);
      value[j] = (b >= first_high && b < first_low);
    end
    return value;
  endfunction
endclass

// Output PPS at the serializer pin, measured in true time against the reference grid
class jd_pps_meter;
  int unsigned latency;
  bit last_bit;
  longint edge_cycle[$];
  int edge_index[$];
  real error_ps[$];

  function new(int unsigned latency_bins);
    latency = latency_bins;
    last_bit = 0;
  endfunction

  function void sample(longint cycle, logic [7:0] word, jd_vcxo vcxo, jd_ref_pps ref_pps);
    for (int j = 0; j < 8; j++) begin
      if (word[j] && !last_bit) begin
        real t = vcxo.true_at(real'(8 * cycle + j + longint'(latency)));
        int k = int'($floor((t - ref_pps.phase_ns) / ref_pps.interval_ns + 0.5));
        edge_cycle.push_back(cycle);
        edge_index.push_back(k);
        error_ps.push_back((t - ref_pps.nominal(k)) * 1000.0);
      end
      last_bit = word[j];
    end
  endfunction
endclass

// Plant of the servo bench: VCXO, DAC receiver, reference source and output meter
class jd_servo_plant;
  jd_vcxo vcxo;
  jd_dac_receiver dac_rx;
  jd_ref_pps ref_pps;
  jd_pps_meter meter;
  longint walk_cycles;
  longint next_walk;
  logic [19:0] dac_words[$];
  longint dac_cycles[$];
  longint dac_starts[$];

  function new(longint unsigned seed, real offset, real slope_per_lsb, int unsigned center_word, real walk_sigma,
               real phase_ns, real interval_ns, real width_ns, int unsigned des_latency,
               int unsigned ser_latency);
    vcxo = new(seed, offset, slope_per_lsb, center_word, walk_sigma);
    dac_rx = new();
    ref_pps = new(phase_ns, interval_ns, width_ns, des_latency);
    meter = new(ser_latency);
    walk_cycles = longint'(interval_ns / 1.875);
    next_walk = walk_cycles;
  endfunction

  // Take the block's pins of cycle c and return the reference word of cycle c + 1
  function logic [7:0] tick(longint cycle, logic sclk, logic sync_n, logic sdin, logic [7:0] pps_out);
    logic [19:0] word;

    // Retune on a finished DAC frame
    if ((sync_n === 1'b0 || dac_rx.in_frame) && dac_rx.sample(cycle, sclk, sync_n, sdin, word)) begin
      vcxo.set_dac(int'(word), real'(8 * cycle));
      ref_pps.place(vcxo);
      dac_words.push_back(word);
      dac_cycles.push_back(cycle);
      dac_starts.push_back(dac_rx.start_cycle);
    end

    // Step the random walk once per interval
    if (cycle >= next_walk) begin
      vcxo.walk_step(real'(8 * cycle));
      ref_pps.place(vcxo);
      next_walk += walk_cycles;
    end

    // Measure the output PPS
    if (pps_out != '0 || meter.last_bit) meter.sample(cycle, pps_out, vcxo, ref_pps);
    return ref_pps.word(cycle + 1, vcxo);
  endfunction
endclass

// Transaction-level model of the PPS servo

class jd_servo_model;
  typedef logic signed [127:0] tu_t;

  typedef enum {
    OFF,
    ACQ_WAIT,
    ACQ_FIRST,
    ACQ_SECOND,
    STEP,
    TRACK,
    LOCKED,
    HOLDOVER
  } state_e;

  typedef struct {
    longint cycle;
    string name;
  } event_t;

  typedef struct {
    longint cycle;
    longint value;
  } value_t;

  // Plant assumption of the loop gains
  localparam real DacSlope = 20.0e-6 / 1048576.0;
  localparam int unsigned DacCenter = 20'h80000;

  localparam tu_t NsTu = tu_t'(1) <<< 32;
  localparam longint IntMax = 64'sd2147483647;
  localparam longint IntMin = -64'sd2147483648;
  localparam longint IMax = (64'sd1 <<< 36) - 1;
  localparam longint WordMax = (64'sd1 <<< 20) - 1;
  localparam longint TermMax = (64'sd1 <<< 37) - 1;
  localparam longint TermMin = -(64'sd1 <<< 37);

  // Registers and time base settings
  servo_regs_t regs;
  longint interval_ns;
  tu_t addend;

  // Time model, piecewise linear between steps
  longint seg_cycle[$];
  tu_t seg_time[$];

  // Loop state
  state_e state;
  longint integ;
  longint avg;
  longint word;
  bit locked;
  bit holdover;
  bit ref_lost;
  int lock_run;
  int miss_run;
  int range_errors;
  bit used;
  longint first_e16;
  longint step_cycle;
  longint next_end;
  int unsigned last_dac;
  bit anti_windup;

  // Cycle in which the loop became active, and the last interval end and timestamp seen, for the ones that the
  // loop takes just after it becomes active
  longint active_from;
  longint last_end;
  longint last_ts_cycle;
  tu_t last_ts;

  // DAC frames: requests in cycle order, the word waiting for the DAC and the first free cycle
  value_t dac_requests[$];
  bit dac_waiting;
  value_t dac_wait;
  longint dac_free;
  int dac_replaced;
  int dac_delayed;
  int dac_dropped;

  // Expected outputs
  event_t events[$];
  event_t flags[$];
  value_t phase_err[$];
  value_t dac_avg[$];
  value_t dac_words[$];
  value_t steps[$];
  string trace[$];
  bit verbose;

  function new();
    state = OFF;
    integ = 0;
    avg = 0;
    word = DacCenter;
    last_dac = DacCenter;
    locked = 0;
    holdover = 0;
    ref_lost = 0;
    next_end = -1;
    active_from = -1;
    last_end = -1;
    last_ts_cycle = -1;
    verbose = 0;
    anti_windup = 1;
    dac_waiting = 0;
    dac_free = 0;
    dac_replaced = 0;
    dac_delayed = 0;
    dac_dropped = 0;
  endfunction

  function void configure(servo_regs_t regs, longint interval_ns, tu_t addend);
    this.regs = regs;
    this.interval_ns = interval_ns;
    this.addend = addend;
  endfunction

  // Time model

  function void calibrate(longint cycle, tu_t time_tu);
    seg_cycle.delete();
    seg_time.delete();
    seg_cycle.push_back(cycle);
    seg_time.push_back(time_tu);
    next_end = find_end(cycle);
  endfunction

  function tu_t time_at(longint cycle);
    int s = 0;
    for (int i = 0; i < seg_cycle.size(); i++) if (seg_cycle[i] <= cycle) s = i;
    return seg_time[s] + tu_t'(cycle - seg_cycle[s]) * addend;
  endfunction

  function tu_t phase_at(longint cycle);
    tu_t r = tu_t'(interval_ns) * NsTu;
    tu_t t = time_at(cycle);
    tu_t p = t % r;
    return p < 0 ? p + r : p;
  endfunction

  function bit past_half(longint cycle);
    return phase_at(cycle) >= tu_t'(interval_ns / 2) * NsTu;
  endfunction

  // First interval end after cycle a
  function longint find_end(longint a);
    tu_t r = tu_t'(interval_ns) * NsTu;
    tu_t h = tu_t'(interval_ns / 2) * NsTu;
    tu_t t = time_at(a);
    tu_t base = t - phase_at(a);
    tu_t x = past_half(a) ? base + r + h : base + h;
    return a + longint'((x - t + addend - 1) / addend);
  endfunction

  // A step of delta that takes effect in cycle j
  function void apply_step(longint j, tu_t delta);
    tu_t old_time = time_at(j - 1);
    seg_cycle.push_back(j);
    seg_time.push_back(old_time + addend + delta);
    if (next_end >= j) begin
      if (!past_half(j - 1) && past_half(j)) next_end = j;
      else next_end = find_end(j);
    end
  endfunction

  // Arithmetic of the specification

  function longint round_shift(longint x, int s);
    if (s == 0) return x;
    return (x + (64'sd1 <<< (s - 1))) >>> s;
  endfunction

  function longint clamp(longint x, longint lo, longint hi);
    if (x < lo) return lo;
    if (x > hi) return hi;
    return x;
  endfunction

  // Signed phase error of a timestamp in 2^-32 ns
  function tu_t error_tu(tu_t ts);
    tu_t r = tu_t'(interval_ns) * NsTu;
    tu_t p = ts % r;
    if (p < 0) p += r;
    if ((p >>> 32) >= tu_t'(interval_ns / 2)) return p - r;
    return p;
  endfunction

  function void note(longint cycle, string what);
    string line = $sformatf("[%0d] model %s: %s", cycle, state.name(), what);
    trace.push_back(line);
    if (verbose) $display("%s", line);
  endfunction

  function void raise(longint cycle, string name);
    event_t ev;
    ev.cycle = cycle;
    ev.name = name;
    events.push_back(ev);
  endfunction

  // Record the flags from a cycle on
  function void set_flags(longint cycle, bit new_locked, bit new_holdover, bit new_ref_lost);
    event_t ev;
    string previous = $sformatf("%0d%0d%0d", locked, holdover, ref_lost);
    if (new_locked && !locked) raise(cycle, "lock_gained");
    if (!new_locked && locked) raise(cycle, "lock_lost");

    // Two changes in one cycle show as the last one only
    if (flags.size() > 0 && flags[flags.size()-1].cycle == cycle) begin
      void'(flags.pop_back());
      previous = flags.size() > 0 ? flags[flags.size()-1].name : "000";
    end
    ev.cycle = cycle;
    ev.name = $sformatf("%0d%0d%0d", new_locked, new_holdover, new_ref_lost);
    if (ev.name != previous) flags.push_back(ev);
    locked = new_locked;
    holdover = new_holdover;
    ref_lost = new_ref_lost;
  endfunction

  // A loop word requested in a cycle
  function void send(longint cycle, longint value);
    value_t v;
    int k = dac_requests.size();
    word = value;
    v.cycle = cycle;
    v.value = value;
    while (k > 0 && dac_requests[k-1].cycle > cycle) k--;
    dac_requests.insert(k, v);
  endfunction

  // Start a frame in cycle w
  function void start_frame(longint w, longint value);
    value_t v;
    v.cycle = w;
    v.value = value;
    dac_words.push_back(v);
    last_dac = 32'(value);
    dac_free = w + 1 + 50 * (longint'(regs.dac_div) + 1);
  endfunction

  // Start the frames of every request up to a cycle; a waiting word starts when the DAC is free and a
  // newer request replaces it
  function void resolve_dac(longint upto);
    forever begin
      bit have_request = dac_requests.size() > 0 && dac_requests[0].cycle <= upto;
      if (dac_waiting && dac_free <= upto && (!have_request || dac_requests[0].cycle > dac_free)) begin
        start_frame(dac_free, dac_wait.value);
        dac_waiting = 0;
        continue;
      end
      if (!have_request) break;
      begin
        value_t v = dac_requests.pop_front();
        if (v.cycle >= dac_free) begin
          start_frame(v.cycle, v.value);
          dac_waiting = 0;
        end else begin
          if (dac_waiting) dac_replaced++;
          else dac_delayed++;
          dac_wait = v;
          dac_waiting = 1;
        end
      end
    end
  endfunction

  // Word of the last frame started up to a cycle
  function longint frame_word(longint upto);
    resolve_dac(upto);
    return longint'(last_dac);
  endfunction

  function void push_value(ref value_t queue[$], input longint cycle, input longint value);
    value_t v;
    v.cycle = cycle;
    v.value = value;
    queue.push_back(v);
  endfunction

  // Loop on and off

  function void activate(longint cycle);
    if (state != OFF) return;
    resolve_dac(cycle);
    integ = longint'(last_dac) <<< 16;
    avg = integ;
    lock_run = 0;
    miss_run = 0;
    used = 0;
    state = ACQ_WAIT;
    active_from = cycle;
    note(cycle, $sformatf("active from DAC word 0x%05h", last_dac));

    // Take an interval end or a timestamp of the two cycles before, because each is handled three cycles later
    if (last_end >= cycle - 2 && !(last_ts_cycle >= cycle - 2 && last_ts_cycle < last_end)) interval_end(last_end);
    if (last_ts_cycle >= cycle - 2) timestamp(last_ts_cycle, last_ts);
    if (last_end >= cycle - 2 && last_ts_cycle >= cycle - 2 && last_ts_cycle < last_end) interval_end(last_end);
  endfunction

  function void deactivate(longint cycle);
    if (state == OFF) return;

    // Drop the loop's waiting and later words, and let a started frame finish
    resolve_dac(cycle);
    dac_dropped += dac_waiting + dac_requests.size();
    dac_waiting = 0;
    dac_requests.delete();
    state = OFF;
    set_flags(cycle + 1, 0, 0, 0);
    note(cycle, "off");
  endfunction

  // A software DAC write requested in cycle w
  function void software_write(longint w, int unsigned value);
    resolve_dac(w);
    if (w < dac_free) begin
      note(w, $sformatf("software DAC word 0x%05h ignored behind a busy frame", value));
      return;
    end
    start_frame(w, value);
    note(w, $sformatf("software DAC word 0x%05h", value));
  endfunction

  // Interval end in cycle e
  function void interval_end(longint e);
    last_end = e;
    next_end = find_end(e);
    if (e < active_from - 2) return;
    case (state)
      ACQ_FIRST: state = ACQ_SECOND;
      ACQ_SECOND: begin
        state = ACQ_WAIT;
        count_missing(e);
      end
      ACQ_WAIT: count_missing(e);
      STEP: begin
        if (e >= step_cycle + 192) begin
          state = TRACK;
          lock_run = 0;
          miss_run = 0;
          note(e, "step over, tracking");
        end
      end
      TRACK, LOCKED: begin
        if (!used) begin
          if (state == TRACK) lock_run = 0;
          count_missing(e);
        end
      end
      default: ;
    endcase
    used = 0;
  endfunction

  // A missing interval, and the reference loss at LOSS_COUNT of them in a row
  function void count_missing(longint e);
    raise(e + 4, "missing");
    miss_run++;
    note(e, $sformatf("missing interval %0d", miss_run));
    if (miss_run >= (regs.loss_count > 0 ? int'(regs.loss_count) : 1)) enter_holdover(e);
  endfunction

  function void enter_holdover(longint e);
    state = HOLDOVER;
    integ = avg;
    send(e + 5, avg >>> 16);
    raise(e + 4, "ref_loss");
    set_flags(e + 4, 0, 1, 1);
    note(e, "holdover");
  endfunction

  // Timestamp ts arriving in cycle t
  function void timestamp(longint t, tu_t ts);
    tu_t e = error_tu(ts);
    longint e16 = longint'(e >>> 16);
    longint e32 = clamp(e16, IntMin, IntMax);
    bit out_of_range = (e16 != e32);
    longint thresh = longint'(regs.lock_thresh) * 256;
    longint win = longint'(regs.accept_win) * 65536;
    bit under = (e16 > -thresh) && (e16 < thresh);
    bit in_window = (e16 >= -win) && (e16 <= win);
    last_ts_cycle = t;
    last_ts = ts;

    // A caller that feeds the model late can bring events from before the loop became active
    if (t < active_from - 2) return;
    case (state)
      OFF, STEP: ;
      ACQ_WAIT, ACQ_FIRST: begin
        miss_run = 0;
        first_e16 = e16;
        push_value(phase_err, t + 4, e32);
        state = ACQ_FIRST;
        note(t, $sformatf("first edge, error %0d", e16));
      end
      ACQ_SECOND: begin
        miss_run = 0;
        push_value(phase_err, t + 4, e32);
        frequency_step(t, e16, e);
      end
      TRACK: begin
        if (used) raise(t + 4, "doubled");
        else use_edge(t, e16, e32, out_of_range, under);
      end
      LOCKED: begin
        if (!in_window) raise(t + 4, "outside");
        else if (used) raise(t + 4, "doubled");
        else use_edge(t, e16, e32, out_of_range, under);
      end
      HOLDOVER: begin
        raise(t + 4, "ref_return");
        set_flags(t + 4, 0, holdover, 0);
        miss_run = 0;
        first_e16 = e16;
        push_value(phase_err, t + 4, e32);
        state = ACQ_FIRST;
        used = 1;
        note(t, $sformatf("reference returned, error %0d", e16));
      end
      default: ;
    endcase
  endfunction

  // Frequency correction and the acquisition step
  function void frequency_step(longint t, longint e16, tu_t e);
    longint r16 = interval_ns <<< 16;
    longint d = e16 - first_e16;
    longint d32;
    logic signed [63:0] step_ns;
    if (d >= (interval_ns <<< 15)) d -= r16;
    if (d < -(interval_ns <<< 15)) d += r16;
    d32 = clamp(d, IntMin, IntMax);
    integ = clamp(integ - 256 * round_shift(longint'(regs.freq_gain) * d32, int'(regs.freq_shift)), 0, IMax);
    word = clamp(integ >>> 16, 0, WordMax);
    avg = word <<< 16;
    send(t + 16, word);
    push_value(dac_avg, t + 17, word);
    set_flags(t + 4, 0, 0, 0);
    step_cycle = t + 4;
    push_value(steps, t + 4, longint'(-e));
    state = STEP;
    note(t, $sformatf("second edge, drift %0d, word 0x%05h, step %0d tu", d, word, -e));
  endfunction

  // Integrator after one update, with conditional integration: the integral term is not applied in the
  // direction in which the proportional word alone already saturates
  function longint loop_integrate(longint integ_before, longint e32, output longint i_term, output longint p_term);
    longint u;
    i_term = clamp(round_shift(longint'(regs.ki) * e32, int'(regs.ki_shift)), TermMin, TermMax);
    p_term = clamp(round_shift(longint'(regs.kp) * e32, int'(regs.kp_shift)), TermMin, TermMax);
    u = integ_before - 256 * p_term;
    if (anti_windup && ((u > IMax && i_term < 0) || (u < 0 && i_term > 0))) return integ_before;
    return clamp(integ_before - 256 * i_term, 0, IMax);
  endfunction

  // Phase errors of a recovery in TRACK from an error of e0 ns, on an ideal plant of fractional offset y0 at
  // mid-scale with the assumed tuning slope. Each word takes effect after a fraction of its interval, and no
  // timestamp is quantized.
  function void predict_recovery(longint integ_start, longint word_start, real e0_ns, real y0, real delay_fraction,
                                 int count, output real errors[$]);
    longint integ_now = integ_start;
    longint word_before = word_start;
    real e_ns = e0_ns;
    errors.delete();
    for (int n = 0; n < count; n++) begin
      longint e32 = clamp(longint'($floor(e_ns * 65536.0)), IntMin, IntMax);
      longint i_term;
      longint p_term;
      longint w;
      errors.push_back(e_ns);
      integ_now = loop_integrate(integ_now, e32, i_term, p_term);
      w = clamp((integ_now - 256 * p_term) >>> 16, 0, WordMax);
      e_ns += real'(interval_ns) * ((1.0 - delay_fraction) * (y0 + DacSlope * (real'(w) - real'(DacCenter)))
                                   + delay_fraction * (y0 + DacSlope * (real'(word_before) - real'(DacCenter))));
      word_before = w;
    end
  endfunction

  // A used timestamp in TRACK or LOCKED
  function void use_edge(longint t, longint e16, longint e32, bit out_of_range, bit under);
    longint i_term;
    longint p_term;
    used = 1;
    miss_run = 0;
    push_value(phase_err, t + 4, e32);
    if (out_of_range) begin
      range_errors++;
      first_e16 = e16;
      set_flags(t + 4, 0, 0, 0);
      state = ACQ_FIRST;
      note(t, "out of range, reacquiring");
      return;
    end

    // Loop update
    integ = loop_integrate(integ, e32, i_term, p_term);
    word = clamp((integ - 256 * p_term) >>> 16, 0, WordMax);
    avg = avg + (((word <<< 16) - avg) >>> regs.avg_log2);
    send(t + 16, word);
    push_value(dac_avg, t + 19, avg >>> 16);

    // Lock count
    if (state == TRACK) begin
      if (under) begin
        lock_run++;
        if (lock_run >= (regs.lock_count > 0 ? int'(regs.lock_count) : 1)) begin
          state = LOCKED;
          set_flags(t + 4, 1, 0, 0);
        end
      end else begin
        lock_run = 0;
      end
    end else if (!under) begin
      state = TRACK;
      lock_run = 0;
      set_flags(t + 4, 0, 0, 0);
    end
    note(t, $sformatf("update, error %0d, word 0x%05h, lock run %0d", e16, word, lock_run));
  endfunction
endclass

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
    verbose = 0;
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
    if (new_locked && !locked) raise(cycle, "lock_gained");
    if (!new_locked && locked) raise(cycle, "lock_lost");
    if (new_locked != locked || new_holdover != holdover || new_ref_lost != ref_lost) begin
      ev.cycle = cycle;
      ev.name = $sformatf("%0d%0d%0d", new_locked, new_holdover, new_ref_lost);
      flags.push_back(ev);
    end
    locked = new_locked;
    holdover = new_holdover;
    ref_lost = new_ref_lost;
  endfunction

  function void send(longint cycle, longint value);
    value_t v;
    word = value;
    v.cycle = cycle;
    v.value = value;
    dac_words.push_back(v);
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
    integ = longint'(last_dac) <<< 16;
    avg = integ;
    lock_run = 0;
    miss_run = 0;
    used = 0;
    state = ACQ_WAIT;
    note(cycle, $sformatf("active from DAC word 0x%05h", last_dac));
  endfunction

  function void deactivate(longint cycle);
    if (state == OFF) return;
    state = OFF;
    set_flags(cycle + 1, 0, 0, 0);
    note(cycle, "off");
  endfunction

  // A software DAC write requested in cycle w
  function void software_write(longint w, int unsigned value);
    send(w, value);
    note(w, $sformatf("software DAC word 0x%05h", value));
  endfunction

  // Interval end in cycle e
  function void interval_end(longint e);
    next_end = find_end(e);
    case (state)
      ACQ_FIRST: state = ACQ_SECOND;
      ACQ_SECOND: state = ACQ_WAIT;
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
          raise(e + 4, "missing");
          miss_run++;
          if (state == TRACK) lock_run = 0;
          note(e, $sformatf("missing interval %0d", miss_run));
          if (miss_run >= (regs.loss_count > 0 ? int'(regs.loss_count) : 1)) enter_holdover(e);
        end
      end
      default: ;
    endcase
    used = 0;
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
    case (state)
      OFF, STEP: ;
      ACQ_WAIT, ACQ_FIRST: begin
        first_e16 = e16;
        push_value(phase_err, t + 4, e32);
        state = ACQ_FIRST;
        note(t, $sformatf("first edge, error %0d", e16));
      end
      ACQ_SECOND: begin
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
    i_term = round_shift(longint'(regs.ki) * e32, int'(regs.ki_shift));
    p_term = round_shift(longint'(regs.kp) * e32, int'(regs.kp_shift));
    integ = clamp(integ - 256 * i_term, 0, IMax);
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

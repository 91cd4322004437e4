// Trace stream sink and frame parser

class jd_trace;
  logic [7:0] flags;
  logic [47:0] pulse_index;
  logic [47:0] sec;
  logic [29:0] ns;
  logic [15:0] residual;
  logic [3:0] align;
  logic [1:0] out_mode;
  logic [2:0] avg_log2;
  logic [4:0] hp_k;
  logic [8:0] gauge;
  logic [21:0] win_offset;
  logic [17:0] win_length;
  int unsigned count;
  int unsigned start;
  int unsigned stride;
  logic [21:0] chirp;
  shortint samples[$];
  int unsigned stream_invalid;
  int unsigned other_invalid;
  int unsigned faded;
  int unsigned ovr;
  int unsigned host_lost;
  longint unsigned start_cycle;
  longint unsigned end_cycle;

  function string describe();
    return $sformatf({"trace k=%0d flags=%02h count=%0d start=%0d stride=%0d align=%0d L=%0d mode=%0d hp_k=%0d",
                      " avg=%0d inv=%0d/%0d fade=%0d ovr=%0d lost=%0d"},
                     pulse_index, flags, count, start, stride, align, gauge, out_mode, hp_k, avg_log2,
                     stream_invalid, other_invalid, faded, ovr, host_lost);
  endfunction
endclass

class jd_axis_sink;
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
  } window_t;

  typedef enum {
    HDR0,
    HDR1,
    HDR2,
    SAMPLES,
    TRAILER,
    RESYNC
  } state_e;

  // Knobs
  real ready_prob = 1.0;
  window_t stall_windows[$];

  // Output towards the block
  logic tready;

  // Results
  jd_trace traces[$];
  int unsigned errors;
  int unsigned beats;
  int unsigned truncated;
  int unsigned resync_beats;
  longint unsigned cycles;

  local jd_rng rng;
  local state_e state;
  local jd_trace cur;
  local int unsigned sample_beats;
  local int unsigned beat_index;
  local axis_t prev;
  local bit prev_ready;
  local bit have_prev;

  function new(longint unsigned seed);
    rng = new(seed);
    tready = 1'b1;
    state = HDR0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 10) $display("[axis_sink] ERROR cycle %0d: %s", cycles, msg);
  endfunction

  // Restart the parser; a frame cut by a reset is counted and dropped
  function void reset(bit expect_cut);
    if (state != HDR0) truncated++;
    state = expect_cut ? RESYNC : HDR0;
    have_prev = 0;
  endfunction

  local function void header0(axis_t beat);
    cur = new();
    cur.start_cycle = cycles;
    if (beat.data[23:16] != TraceVersion) error($sformatf("version %02h", beat.data[23:16]));
    if (beat.data[31:29] != 3'b000) error("reserved header flag bits set");
    cur.flags = beat.data[31:24];
    cur.pulse_index = beat.data[79:32];
    cur.sec = beat.data[127:80];
  endfunction

  local function void header1(axis_t beat);
    cur.ns = beat.data[29:0];
    cur.residual = beat.data[45:30];
    cur.align = beat.data[49:46];
    cur.out_mode = beat.data[51:50];
    cur.avg_log2 = beat.data[54:52];
    cur.hp_k = beat.data[59:55];
    cur.gauge = beat.data[68:60];
    cur.win_offset = beat.data[90:69];
    cur.win_length = beat.data[108:91];
    cur.count = int'(beat.data[126:109]);
    if (beat.data[127] != 1'b0) error("header bit 127 set");
    if (cur.count == 0) error("sample count 0");
    sample_beats = (cur.count + 7) / 8;
  endfunction

  local function void header2(axis_t beat);
    cur.start = int'(beat.data[17:0]);
    cur.stride = int'(beat.data[35:18]);
    cur.chirp = beat.data[57:36];
    if (beat.data[127:58] != '0) error("header beat 2 bits 127:58 not zero");
    if (cur.stride == 0) error("stride 0");
  endfunction

  local function void sample_beat(axis_t beat);
    int unsigned lanes = cur.count - 8 * beat_index;
    logic [15:0] keep_expected;
    if (lanes > 8) lanes = 8;
    keep_expected = (lanes == 8) ? 16'hFFFF : 16'((1 << (2 * lanes)) - 1);
    if (beat.keep != keep_expected)
      error($sformatf("sample beat %0d TKEEP %04h, expected %04h", beat_index, beat.keep, keep_expected));
    for (int lane = 0; lane < 8; lane++) begin
      if (lane < int'(lanes)) cur.samples.push_back(shortint'(beat.data[16*lane+:16]));
      else if (beat.data[16*lane+:16] != 16'h0) error("padding lane not zero");
    end
  endfunction

  local function void trailer(axis_t beat);
    if (beat.data[127:120] != 8'hE5) error($sformatf("trailer marker %02h", beat.data[127:120]));
    cur.stream_invalid = int'(beat.data[23:0]);
    cur.other_invalid = int'(beat.data[47:24]);
    cur.faded = int'(beat.data[71:48]);
    cur.ovr = int'(beat.data[95:72]);
    cur.host_lost = int'(beat.data[119:96]);
    cur.end_cycle = cycles;
    traces.push_back(cur);
  endfunction

  // Parse one accepted beat
  local function void accept(axis_t beat);
    bit is_magic = beat.data[15:0] == TraceMagic;
    beats++;
    if (state == RESYNC) begin
      if (!is_magic) begin
        resync_beats++;
        return;
      end
      state = HDR0;
    end
    if (state != SAMPLES && beat.keep != '1) error($sformatf("TKEEP %04h on a header or trailer beat", beat.keep));
    if (beat.last && state != TRAILER) error("TLAST before the trailer");
    case (state)
      HDR0: begin
        if (!is_magic) begin
          error($sformatf("header magic %04h", beat.data[15:0]));
          return;
        end
        header0(beat);
        state = HDR1;
      end
      HDR1: begin
        header1(beat);
        state = HDR2;
      end
      HDR2: begin
        header2(beat);
        beat_index = 0;
        state = SAMPLES;
      end
      SAMPLES: begin
        sample_beat(beat);
        beat_index++;
        if (beat_index == sample_beats) state = TRAILER;
      end
      TRAILER: begin
        if (!beat.last) error("trailer without TLAST");
        trailer(beat);
        state = HDR0;
      end
      default: ;
    endcase
  endfunction

  // Advance one cycle; out holds the block's stream outputs sampled at this edge
  function void tick(axis_t out, longint unsigned now);
    cycles = now;
    if (have_prev && prev.valid && !prev_ready) begin
      if (!out.valid) error("TVALID dropped before TREADY");
      else if (out.data != prev.data || out.keep != prev.keep || out.last != prev.last)
        error("stream payload changed while waiting");
    end
    if (out.valid && tready) accept(out);
    prev = out;
    prev_ready = tready;
    have_prev = 1;
    tready = rng.chance(ready_prob);
    foreach (stall_windows[i])
      if (now >= stall_windows[i].start && now < stall_windows[i].stop) tready = 1'b0;
  endfunction

  function bit in_frame();
    return state != HDR0 && state != RESYNC;
  endfunction
endclass

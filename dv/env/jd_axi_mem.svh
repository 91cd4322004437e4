// AXI4 memory with latency, stalls, errors and a protocol checker

class jd_axi_mem;
  typedef logic [AxiDataWidth-1:0] beat_t;

  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    int unsigned latency;
  } window_t;

  typedef struct {
    logic [AxiAddrWidth-1:0] lo;
    logic [AxiAddrWidth-1:0] hi;
  } region_t;

  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiIdWidth-1:0] id;
    int unsigned beats;
    longint unsigned due;
    logic [1:0] resp;
    beat_t data[16];
  } rd_burst_t;

  typedef struct {
    logic [AxiAddrWidth-1:0] addr;
    logic [AxiIdWidth-1:0] id;
    int unsigned beats;
  } aw_t;

  typedef struct {
    longint unsigned due;
    logic [AxiIdWidth-1:0] id;
    logic [1:0] resp;
    logic [AxiAddrWidth-1:0] addr;
  } b_t;

  typedef struct {
    longint unsigned cycle;
    logic [AxiAddrWidth-1:0] addr;
    logic [1:0] resp;
    beat_t data[16];
  } wr_log_t;

  // Knobs
  int unsigned rd_lat_min = 107;
  int unsigned rd_lat_max = 800;
  int unsigned b_lat_min = 10;
  int unsigned b_lat_max = 60;
  real w_stall_frac = 0.0;
  real rerr_prob = 0.0;
  real berr_prob = 0.0;
  window_t lat_windows[$];
  window_t w_stall_windows[$];
  window_t aw_stall_windows[$];
  int unsigned rerr_addr[logic [AxiAddrWidth-1:0]];
  int unsigned berr_addr[logic [AxiAddrWidth-1:0]];
  region_t regions[$];
  bit log_writes = 1;
  int unsigned max_rd_outstanding = 32;
  int unsigned max_wr_outstanding = 32;

  // Output towards the block
  axi_rsp_t rsp;

  // Results
  int unsigned errors;
  string messages[$];
  wr_log_t wr_log[$];
  logic [AxiAddrWidth-1:0] ar_log[$];
  longint unsigned ar_cycles[$];
  longint unsigned rd_bursts;
  longint unsigned wr_bursts;
  longint unsigned rerr_bursts;
  longint unsigned berr_bursts;
  longint unsigned w_stall_cycles;
  longint unsigned cycles;
  int unsigned peak_rd_outstanding;
  int unsigned peak_wr_outstanding;

  local jd_rng rng;
  local longint unsigned fill_seed;
  local beat_t mem[longint unsigned];
  local rd_burst_t rd_q[$];
  local int unsigned r_beat;
  local aw_t aw_q[$];
  local beat_t w_data[$];
  local int unsigned w_bursts_ready;
  local int unsigned w_beats_cur;
  local b_t b_q[$];
  local int unsigned rd_outstanding;
  local int unsigned wr_outstanding;
  local int unsigned wr_pending[logic [AxiAddrWidth-1:0]];
  local axi_req_t prev_req;
  local axi_rsp_t prev_rsp;
  local bit have_prev;
  local logic [AxiIdWidth-1:0] ar_id_seen;
  local logic [AxiIdWidth-1:0] aw_id_seen;

  function new(longint unsigned seed);
    rng = new(seed);
    fill_seed = seed * 64'd6364136223846793005 + 64'd1442695040888963407;
    reset();
  endfunction

  // Drop every transaction in flight; memory content is kept
  function void reset();
    rsp = '0;
    rsp.ar_ready = 1'b1;
    rsp.aw_ready = 1'b1;
    rsp.w_ready = 1'b1;
    rd_q.delete();
    aw_q.delete();
    w_data.delete();
    b_q.delete();
    wr_pending.delete();
    r_beat = 0;
    w_bursts_ready = 0;
    w_beats_cur = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
    have_prev = 0;
  endfunction

  function void error(string msg);
    errors++;
    if (messages.size() < 20) messages.push_back(msg);
    if (errors <= 5) $display("[axi_mem] ERROR cycle %0d: %s", cycles, msg);
  endfunction

  function void add_region(logic [AxiAddrWidth-1:0] base, longint unsigned bytes);
    region_t r;
    r.lo = base;
    r.hi = base + bytes;
    regions.push_back(r);
  endfunction

  // Fill an unwritten beat with random content
  function beat_t fill(longint unsigned index);
    beat_t value;
    for (int i = 0; i < 4; i++) begin
      longint unsigned z = (index * 4 + longint'(i)) + fill_seed;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      z = z ^ (z >> 31);
      value[64*i+:64] = z;
    end
    return value;
  endfunction

  function beat_t peek(logic [AxiAddrWidth-1:0] addr);
    longint unsigned index = longint'(addr >> 5);
    if (mem.exists(index)) return mem[index];
    return fill(index);
  endfunction

  function void poke(logic [AxiAddrWidth-1:0] addr, beat_t value);
    mem[longint'(addr >> 5)] = value;
  endfunction

  function record_t peek_record(logic [AxiAddrWidth-1:0] addr);
    beat_t beat = peek(addr);
    return addr[4] ? record_t'(beat[255:128]) : record_t'(beat[127:0]);
  endfunction

  local function bit in_window(ref window_t list[$], longint unsigned now, output int unsigned latency);
    foreach (list[i]) begin
      if (now >= list[i].start && now < list[i].stop) begin
        latency = list[i].latency;
        return 1;
      end
    end
    latency = 0;
    return 0;
  endfunction

  local function void check_region(string kind, logic [AxiAddrWidth-1:0] addr);
    foreach (regions[i]) begin
      if (addr >= regions[i].lo && addr + 512 <= regions[i].hi) return;
    end
    error($sformatf("%s burst at 0x%0h outside the state area", kind, addr));
  endfunction

  local function void check_shape(string kind, axi_ax_t ax);
    if (ax.len != 8'd15 || ax.size != 3'd5 || ax.burst != 2'b01)
      error($sformatf("%s burst shape len %0d size %0d burst %0d", kind, ax.len, ax.size, ax.burst));
    if (ax.addr[8:0] != 0) error($sformatf("%s address 0x%0h not 512 B aligned", kind, ax.addr));
    if (ax.lock != 1'b0 || ax.cache != 4'b0011 || ax.prot != 3'b000 || ax.qos != 4'h0)
      error($sformatf("%s attributes lock %0d cache %0h prot %0d qos %0d", kind, ax.lock, ax.cache,
                      ax.prot, ax.qos));
    if (ax.id != '0) error($sformatf("%s ID %0d, expected 0", kind, ax.id));
    check_region(kind, ax.addr);
  endfunction

  // Check that a held request keeps its payload
  local function void check_stable(axi_req_t req);
    if (!have_prev) return;
    if (prev_req.ar_valid && !prev_rsp.ar_ready) begin
      if (!req.ar_valid) error("ARVALID dropped before ARREADY");
      else if (req.ar != prev_req.ar) error("AR payload changed while waiting");
    end
    if (prev_req.aw_valid && !prev_rsp.aw_ready) begin
      if (!req.aw_valid) error("AWVALID dropped before AWREADY");
      else if (req.aw != prev_req.aw) error("AW payload changed while waiting");
    end
    if (prev_req.w_valid && !prev_rsp.w_ready) begin
      if (!req.w_valid) error("WVALID dropped before WREADY");
      else if (req.w != prev_req.w) error("W payload changed while waiting");
    end
  endfunction

  local function void accept_ar(axi_ax_t ar, longint unsigned now);
    rd_burst_t burst;
    int unsigned latency;
    check_shape("read", ar);
    if (rd_outstanding != 0 && ar.id != ar_id_seen) error("ARID changed with reads outstanding");
    ar_id_seen = ar.id;
    if (wr_pending.exists(ar.addr))
      error($sformatf("read of 0x%0h while its write is outstanding", ar.addr));
    burst.addr = ar.addr;
    burst.id = ar.id;
    burst.beats = int'(ar.len) + 1;
    if (!in_window(lat_windows, now, latency))
      latency = rd_lat_min + rng.below(rd_lat_max - rd_lat_min + 1);
    burst.due = now + latency;
    burst.resp = 2'b00;
    if (rerr_addr.exists(ar.addr) && rerr_addr[ar.addr] != 0) begin
      rerr_addr[ar.addr]--;
      burst.resp = 2'b10;
    end else if (rerr_prob > 0.0 && rng.chance(rerr_prob)) begin
      burst.resp = 2'b10;
    end
    if (burst.resp != 2'b00) rerr_bursts++;
    for (int i = 0; i < 16; i++) burst.data[i] = peek(ar.addr + 40'(32 * i));
    rd_q.push_back(burst);
    ar_log.push_back(ar.addr);
    ar_cycles.push_back(now);
    rd_outstanding++;
    rd_bursts++;
    if (rd_outstanding > peak_rd_outstanding) peak_rd_outstanding = rd_outstanding;
    if (rd_outstanding > max_rd_outstanding)
      error($sformatf("%0d reads outstanding", rd_outstanding));
  endfunction

  local function void accept_aw(axi_ax_t aw);
    aw_t entry;
    check_shape("write", aw);
    if (wr_outstanding != 0 && aw.id != aw_id_seen) error("AWID changed with writes outstanding");
    aw_id_seen = aw.id;
    entry.addr = aw.addr;
    entry.id = aw.id;
    entry.beats = int'(aw.len) + 1;
    aw_q.push_back(entry);
    wr_outstanding++;
    if (wr_pending.exists(aw.addr)) wr_pending[aw.addr]++;
    else wr_pending[aw.addr] = 1;
    if (wr_outstanding > peak_wr_outstanding) peak_wr_outstanding = wr_outstanding;
    if (wr_outstanding > max_wr_outstanding)
      error($sformatf("%0d writes outstanding", wr_outstanding));
  endfunction

  local function void accept_w(axi_w_t w);
    if (w.strb != '1) error("partial WSTRB");
    w_data.push_back(w.data);
    w_beats_cur++;
    if (w.last) begin
      if (w_beats_cur != 16) error($sformatf("WLAST on beat %0d", w_beats_cur));
      w_bursts_ready++;
      w_beats_cur = 0;
    end else if (w_beats_cur >= 16) begin
      error("write burst longer than 16 beats without WLAST");
    end
  endfunction

  // Commit bursts whose address and data have both arrived
  local function void commit(longint unsigned now);
    while (aw_q.size() != 0 && w_bursts_ready != 0) begin
      aw_t aw = aw_q.pop_front();
      b_t b;
      wr_log_t entry;
      w_bursts_ready--;
      b.resp = 2'b00;
      if (berr_addr.exists(aw.addr) && berr_addr[aw.addr] != 0) begin
        berr_addr[aw.addr]--;
        b.resp = 2'b10;
      end else if (berr_prob > 0.0 && rng.chance(berr_prob)) begin
        b.resp = 2'b10;
      end
      entry.cycle = now;
      entry.addr = aw.addr;
      entry.resp = b.resp;
      for (int i = 0; i < 16; i++) begin
        beat_t data = w_data.pop_front();
        entry.data[i] = data;
        if (b.resp == 2'b00) poke(aw.addr + 40'(32 * i), data);
      end
      if (b.resp != 2'b00) berr_bursts++;
      if (log_writes) wr_log.push_back(entry);
      wr_bursts++;
      b.due = now + b_lat_min + rng.below(b_lat_max - b_lat_min + 1);
      b.id = aw.id;
      b.addr = aw.addr;
      b_q.push_back(b);
    end
  endfunction

  // Advance one cycle; req holds the block's outputs sampled at this edge
  function void tick(axi_req_t req, longint unsigned now);
    axi_rsp_t cur = rsp;
    int unsigned unused;
    cycles = now;
    check_stable(req);

    // Take handshakes of this edge
    if (req.ar_valid && cur.ar_ready) accept_ar(req.ar, now);
    if (req.aw_valid && cur.aw_ready) accept_aw(req.aw);
    if (req.w_valid && cur.w_ready) accept_w(req.w);
    if (cur.r_valid && req.r_ready) begin
      r_beat++;
      if (r_beat == rd_q[0].beats) begin
        void'(rd_q.pop_front());
        r_beat = 0;
        rd_outstanding--;
      end
    end
    if (cur.b_valid && req.b_ready) begin
      b_t b = b_q.pop_front();
      wr_outstanding--;
      if (wr_pending[b.addr] <= 1) wr_pending.delete(b.addr);
      else wr_pending[b.addr]--;
    end
    commit(now);

    // Drive ready signals
    rsp.ar_ready = 1'b1;
    rsp.aw_ready = !in_window(aw_stall_windows, now, unused);
    rsp.w_ready = !(in_window(w_stall_windows, now, unused) ||
                    (w_stall_frac > 0.0 && rng.chance(w_stall_frac)));
    if (!rsp.w_ready) w_stall_cycles++;

    // Present the next R beat
    if (!(cur.r_valid && !req.r_ready)) begin
      rsp.r_valid = 1'b0;
      if (rd_q.size() != 0 && now >= rd_q[0].due) begin
        rsp.r_valid = 1'b1;
        rsp.r_id = rd_q[0].id;
        rsp.r_data = rd_q[0].data[r_beat];
        rsp.r_resp = rd_q[0].resp;
        rsp.r_last = (r_beat == rd_q[0].beats - 1);
      end
    end

    // Present the next B response
    if (!(cur.b_valid && !req.b_ready)) begin
      rsp.b_valid = 1'b0;
      if (b_q.size() != 0 && now >= b_q[0].due) begin
        rsp.b_valid = 1'b1;
        rsp.b_id = b_q[0].id;
        rsp.b_resp = b_q[0].resp;
      end
    end

    prev_req = req;
    prev_rsp = cur;
    have_prev = 1;
  endfunction

  function bit quiet();
    return rd_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && w_data.size() == 0;
  endfunction
endclass

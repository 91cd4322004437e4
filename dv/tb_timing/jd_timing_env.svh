// Timing plant and checkers

// Time in 2^-32 ns, signed so that steps can be negative
typedef logic signed [127:0] tfix_t;

localparam tfix_t NsUnit = tfix_t'(1) <<< 32;
localparam tfix_t SecUnit = tfix_t'(64'd1_000_000_000) <<< 32;

function automatic tfix_t tfix_from(logic [47:0] sec, logic [29:0] ns, logic [31:0] frac);
  return (tfix_t'(sec) * SecUnit) + (tfix_t'(ns) <<< 32) + tfix_t'(frac);
endfunction

function automatic string tfix_str(tfix_t t);
  tfix_t ns = t >>> 32;
  tfix_t frac = t & tfix_t'(64'hFFFF_FFFF);
  return $sformatf("%0d.%010d ns", ns, (frac * tfix_t'(64'd10_000_000_000)) >>> 32);
endfunction

// Time model of the block's own time base, piecewise between steps
class jd_time_model;
  tfix_t addend;
  longint seg_start[$];
  longint seg_cycle[$];
  tfix_t seg_time[$];

  function new(tfix_t addend);
    this.addend = addend;
    calibrate(0, 0);
  endfunction

  // Restart the model from one reading
  function void calibrate(longint cycle, tfix_t time_value);
    seg_start.delete();
    seg_cycle.delete();
    seg_time.delete();
    seg_start.push_back(0);
    seg_cycle.push_back(cycle);
    seg_time.push_back(time_value);
  endfunction

  // Add a segment that holds from start_cycle on
  function void add_segment(longint start_cycle, longint cycle, tfix_t time_value);
    seg_start.push_back(start_cycle);
    seg_cycle.push_back(cycle);
    seg_time.push_back(time_value);
  endfunction

  function tfix_t at(longint cycle);
    int s = 0;
    for (int i = 0; i < seg_start.size(); i++) if (seg_start[i] <= cycle) s = i;
    return seg_time[s] + tfix_t'(cycle - seg_cycle[s]) * addend;
  endfunction

  function tfix_t bin();
    return addend >>> 3;
  endfunction
endclass

// Edges seen on a serializer output, in port cycles and bins
class jd_ser_decoder;
  string name;
  bit last_bit;
  longint rise_cycle[$];
  int rise_bin[$];
  int width_bins[$];
  int extra_rises;
  longint high_run;
  bit in_pulse;

  function new(string name);
    this.name = name;
    last_bit = 0;
    extra_rises = 0;
    high_run = 0;
    in_pulse = 0;
  endfunction

  function void clear();
    rise_cycle.delete();
    rise_bin.delete();
    width_bins.delete();
  endfunction

  // Take the word of one cycle
  function void sample(longint cycle, logic [7:0] word);
    for (int j = 0; j < 8; j++) begin
      if (word[j] === 1'bx) begin
        $display("TEST FAILED: %s word has X in cycle %0d", name, cycle);
        $finish;
      end
      if (word[j] && !last_bit) begin
        rise_cycle.push_back(cycle);
        rise_bin.push_back(j);
        high_run = 1;
        in_pulse = 1;
      end else if (word[j]) begin
        high_run++;
      end else if (!word[j] && last_bit && in_pulse) begin
        width_bins.push_back(int'(high_run));
        in_pulse = 0;
      end
      last_bit = word[j];
    end
  endfunction
endclass

// Reference PPS through a deserializer with a latency in bins
class jd_ref_source;
  int latency_bins;
  longint start_position[$];
  int width[$];

  function new(int latency_bins);
    this.latency_bins = latency_bins;
  endfunction

  // Place a pulse whose pin edge falls in the bin at port position
  function void add(longint port_position, int width_bins);
    start_position.push_back(port_position);
    width.push_back(width_bins);
  endfunction

  function logic [7:0] word(longint cycle);
    logic [7:0] result = '0;

    // Forget pulses that ended well before this word
    while (start_position.size() > 0 && start_position[0] + width[0] < 8 * cycle - 64) begin
      void'(start_position.pop_front());
      void'(width.pop_front());
    end
    for (int p = 0; p < start_position.size(); p++) begin
      for (int j = 0; j < 8; j++) begin
        longint position = 8 * cycle + j;
        if (position >= start_position[p] && position < start_position[p] + width[p]) begin
          result[j] = 1'b1;
        end
      end
    end
    return result;
  endfunction
endclass

// Serial DAC frame decoder
class jd_dac_decoder;
  bit last_sclk;
  bit in_frame;
  logic [23:0] shift;
  int bits;
  logic [23:0] frames[$];
  int frame_bits[$];
  longint last_edge_cycle;
  int half_periods[$];

  function new();
    last_sclk = 0;
    in_frame = 0;
    bits = 0;
    last_edge_cycle = -1;
  endfunction

  function void sample(longint cycle, logic sclk, logic sync_n, logic sdin);
    if (!in_frame && sync_n === 1'b0) begin
      in_frame = 1;
      bits = 0;
      shift = '0;
    end
    if (in_frame && sclk !== last_sclk) begin
      if (last_edge_cycle >= 0) half_periods.push_back(int'(cycle - last_edge_cycle));
      last_edge_cycle = cycle;
      if (last_sclk && !sclk && sync_n === 1'b0) begin
        shift = {shift[22:0], sdin};
        bits++;
      end
    end
    if (in_frame && sync_n === 1'b1) begin
      frames.push_back(shift);
      frame_bits.push_back(bits);
      in_frame = 0;
      last_edge_cycle = -1;
    end
    last_sclk = sclk;
  endfunction
endclass

// Minimal AXI4 memory: always ready, fixed read latency, OKAY, address log
class jd_axi_slave;
  int read_latency;
  longint ar_queue_cycle[$];
  logic [39:0] ar_queue_addr[$];
  int beats_left;
  int b_owed;
  logic [39:0] lowest_addr;
  logic [39:0] highest_addr;
  int reads;
  int writes;

  function new(int read_latency);
    this.read_latency = read_latency;
    reset();
  endfunction

  function void reset();
    ar_queue_cycle.delete();
    ar_queue_addr.delete();
    beats_left = 0;
    b_owed = 0;
    reads = 0;
    writes = 0;
    clear_range();
  endfunction

  function void clear_range();
    lowest_addr = '1;
    highest_addr = '0;
  endfunction

  function void note(logic [39:0] addr);
    if (addr < lowest_addr) lowest_addr = addr;
    if (addr + 40'd511 > highest_addr) highest_addr = addr + 40'd511;
  endfunction
endclass

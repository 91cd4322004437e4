// Pulse compressor schedule

package jd_pc_sched_pkg;

  import jd_pkg::*;

  // Free-running cycle count, long enough to time-stamp a bin over the whole latency
  localparam int unsigned CycleWidth = 12;
  localparam int unsigned SlotWidth = CycleWidth - 1;

  // Input blocks, four bins per word of one 256x256 macro
  localparam int unsigned InLanes = 4;
  localparam int unsigned InLaneBits = 64;
  localparam int unsigned InWords = CompLength / InLanes;
  localparam int unsigned InAddrWidth = $clog2(CompLength);
  localparam int unsigned InWordWidth = InAddrWidth - 2;

  // Output buffer, two bins per word of one 256x128 macro
  localparam int unsigned OutWords = CompHop / 2;
  localparam int unsigned OutWordBits = 128;
  localparam int unsigned OutAddrWidth = $clog2(OutWords);

  // Block element index and block count
  localparam int unsigned ElemWidth = $clog2(CompLength);
  localparam int unsigned HopWidth = $clog2(CompHop);
  localparam int unsigned BlockWidth = LenWidth - HopWidth;

  // Pipeline depths in cycles
  localparam int unsigned FeedLatency = 3;
  localparam int unsigned ProductLatency = 6;
  localparam int unsigned HReadLatency = 2;
  localparam int unsigned SpecLatency = HReadLatency + ProductLatency;
  localparam int unsigned RoundLatency = 3;
  localparam int unsigned OutputLead = 4;

  // Start the feed of block 0 so that every word of the live half has been written when it is
  // read. The last word of block k's second half is written one cycle after its lane-3 bin, at
  // 2 * (2 * CompHop - 1) + 1 after the block's first bin, and read CompHop - 4 elements into
  // that half.
  localparam int unsigned FeedStart = 2 * CompHop + 4;

  // Add one register before the output buffer when the engines' latencies would put its writes
  // on the read parity
  localparam int unsigned ParityStage = (jd_pc_pkg::FwdLatency + jd_pc_pkg::InvLatency) % 2;

  // Cycle, after bin 0 arrives, in which the pair of bins 0 and 1 of block 0 is written
  localparam int unsigned OutWrite0 = FeedStart + FeedLatency + jd_pc_pkg::FwdLatency +
      SpecLatency + jd_pc_pkg::InvLatency + RoundLatency + ParityStage + 1;

  // Latency from a bin's input to its output. A shorter transform, which only the formal proofs
  // build, reads its first pair in the cycle after the write.
  localparam int unsigned UnitLatency = (CompLength == 1024) ? CompLatency :
      OutWrite0 + 1 + OutputLead;

  // Cycle, after bin 0 arrives, of the first read of the output buffer and of the flag ring
  localparam int unsigned ReadStart = UnitLatency - OutputLead;

  // Per-block settings that travel with the block through the forward engine
  typedef struct packed {
    logic set;
    logic [CompShiftWidth-1:0] shift;
    logic last;
  } block_desc_t;

  // Pulse entry of the event queue
  typedef struct packed {
    logic [CycleWidth-1:0] stamp;
    ring_idx_t ring_idx;
    len_t win_length;
    logic [CompBinsWidth-1:0] comp_bins;
  } pulse_desc_t;

  // Compressed bin as it is kept in the output buffer
  typedef struct packed {
    logic  sat;
    cplx_t x;
    cplx_t y;
  } comp_bin_t;

  // Input bin flags, each the OR over the bins that one output bin uses
  typedef struct packed {
    logic unsettled;
    logic ovr;
  } bin_flags_t;

  // Spectral and inverse engine words
  typedef logic signed [jd_pc_pkg::FwdOutWidth-1:0] fwd_word_t;
  typedef logic signed [jd_pc_pkg::InvInWidth-1:0] inv_in_t;
  typedef logic signed [jd_pc_pkg::InvOutWidth-1:0] inv_out_t;
  typedef logic signed [HCoefWidth-1:0] h_part_t;

  typedef struct packed {
    h_part_t i;
    h_part_t q;
  } h_coef_t;

endpackage

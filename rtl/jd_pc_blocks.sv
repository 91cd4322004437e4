// Compressor input blocks

`ifndef SYNTHESIS
`define JD_PC_BLOCKS_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_BLOCKS_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pc_blocks
  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          chirp_i,
    input  logic        [InAddrWidth-1:0] slot_i,
    input  bin_hdr_t                      hdr_i,
    input  cplx_t                         x_i,
    input  cplx_t                         y_i,
    input  ring_t                         ring_i,
    output logic                          feed_valid_o,
    output logic                          feed_first_o,
    output cplx_t                         feed_x_o,
    output cplx_t                         feed_y_o,
    output logic                          block_push_o,
    output block_desc_t                   block_o
);

  localparam int unsigned LaneBits = $clog2(InLanes);
  localparam int unsigned SampleBits = 2 * $bits(cplx_t);
  localparam logic [ElemWidth-1:0] LastElem = ElemWidth'(CompLength - 1);

  typedef logic [InAddrWidth-1:0] in_addr_t;

  // One bin of both channels in a memory lane
  typedef struct packed {
    logic [InLaneBits-SampleBits-1:0] spare;
    cplx_t x;
    cplx_t y;
  } lane_t;

  // Pulse settings that the feed needs
  typedef struct packed {
    in_addr_t base;
    logic set;
    logic [CompShiftWidth-1:0] shift;
  } feed_cfg_t;

  // Element in flight from the read to the engine
  typedef struct packed {
    logic valid;
    logic first;
    logic [LaneBits-1:0] lane;
    logic zero;
  } feed_meta_t;

  logic in_valid;
  logic in_sop;
  in_addr_t sop_base;
  in_addr_t base_q;
  in_addr_t in_base;
  in_addr_t in_addr;
  logic [LaneBits-1:0] in_lane;

  lane_t stage_q[InLanes];
  logic write_q;
  logic [InWordWidth-1:0] write_word_q;

  logic pending_q;
  logic [InAddrWidth:0] pending_count_q;
  feed_cfg_t pending_cfg_q;
  len_t pending_length_q;
  logic [CompBinsWidth-1:0] pending_bins_q;
  logic fire;

  logic active_q;
  logic [ElemWidth-1:0] elem_q;
  logic [BlockWidth-1:0] block_q;
  logic [BlockWidth-1:0] last_block_q;
  len_t last_bin_q;
  feed_cfg_t cfg_q;
  len_t elem_bin;
  in_addr_t read_addr;
  logic read;
  logic block_end;

  feed_meta_t meta1_q;
  feed_meta_t meta2_q;
  logic [InLanes*InLaneBits-1:0] ram_rdata;
  logic [InLanes*InLaneBits-1:0] word_q;
  // The lane's spare bits are never read
  /* verilator lint_off UNUSEDSIGNAL */
  lane_t pick;
  /* verilator lint_on UNUSEDSIGNAL */

  logic feed_valid_q;
  logic feed_first_q;
  cplx_t feed_x_q;
  cplx_t feed_y_q;

  // Take bins in chirp mode only
  assign in_valid = chirp_i && hdr_i.valid;
  assign in_sop   = in_valid && hdr_i.sop;

  // Place bin 0 at the first lane-0 address at or after the current slot. Every address is then
  // written again only 2,042 cycles or more later, longer than any bin waits for its last read.
  assign sop_base = (slot_i + in_addr_t'(InLanes - 1)) & ~in_addr_t'(InLanes - 1);
  assign in_base  = in_sop ? sop_base : base_q;
  assign in_addr  = in_base + in_addr_t'(hdr_i.bin);
  assign in_lane  = in_addr[LaneBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
    end else if (in_sop) begin
      base_q <= sop_base;
    end
  end

  // Collect four bins, then write the word in the cycle after the bin of lane 3
  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      stage_q[in_lane] <= '{spare: '0, x: x_i, y: y_i};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_word_q <= '0;
    end else begin
      write_q <= in_valid && (in_lane == LaneBits'(InLanes - 1) || hdr_i.eop);
      if (in_valid) begin
        write_word_q <= in_addr[InAddrWidth-1:LaneBits];
      end
    end
  end

  // Hold the pulse until its feed starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_count_q <= '0;
      pending_cfg_q <= '0;
      pending_length_q <= '0;
      pending_bins_q <= '0;
    end else begin
      if (in_sop) begin
        pending_q <= 1'b1;
        pending_count_q <= (InAddrWidth + 1)'(FeedStart - 1);
        pending_cfg_q <= '{
            base: sop_base,
            set: ring_i[hdr_i.ring_idx].cfg.comp_set,
            shift: ring_i[hdr_i.ring_idx].cfg.comp_shift
        };
        pending_length_q <= ring_i[hdr_i.ring_idx].cfg.win_length;
        pending_bins_q <= ring_i[hdr_i.ring_idx].cfg.comp_bins;
      end else begin
        if (pending_count_q != '0) begin
          pending_count_q <= pending_count_q - 1'b1;
        end
        if (fire) begin
          pending_q <= 1'b0;
        end
      end
    end
  end

  assign fire = pending_q && (pending_count_q == (InAddrWidth + 1)'(1));

  // Step through the elements of every block of the pulse, one per cycle
  assign block_end = active_q && (elem_q == LastElem);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      elem_q <= '0;
      block_q <= '0;
      last_block_q <= '0;
      last_bin_q <= '0;
      cfg_q <= '0;
    end else begin
      if (fire) begin
        active_q <= 1'b1;
        elem_q <= '0;
        block_q <= '0;
        last_block_q <= BlockWidth'((pending_length_q - 1'b1) >> HopWidth);
        last_bin_q <= pending_length_q + len_t'(pending_bins_q) - len_t'(2);
        cfg_q <= pending_cfg_q;
      end else if (active_q) begin
        elem_q <= elem_q + 1'b1;
        if (block_end) begin
          block_q <= block_q + 1'b1;
          if (block_q == last_block_q) begin
            active_q <= 1'b0;
          end
        end
      end
    end
  end

  // Read one word for every fourth element, and zero the elements past the look-ahead
  assign elem_bin = {block_q, HopWidth'(0)} + len_t'(elem_q);
  assign read_addr = cfg_q.base + {block_q[0], HopWidth'(0)} + in_addr_t'(elem_q);
  assign read = active_q && (read_addr[LaneBits-1:0] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta1_q <= '0;
      meta2_q <= '0;
    end else begin
      meta1_q <= '{
          valid: active_q,
          first: active_q && (elem_q == '0),
          lane: read_addr[LaneBits-1:0],
          zero: (elem_bin > last_bin_q)
      };
      meta2_q <= meta1_q;
    end
  end

  jd_ram_sp #(
      .Words(InWords),
      .Bits (InLanes * InLaneBits)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (write_q || read),
      .we_i   (write_q),
      .addr_i (write_q ? write_word_q : read_addr[InAddrWidth-1:LaneBits]),
      .wdata_i({stage_q[3], stage_q[2], stage_q[1], stage_q[0]}),
      .rdata_o(ram_rdata)
  );

  // Register the word, then pick the element's lane
  always_ff @(posedge clk_i) begin
    if (meta1_q.valid && meta1_q.lane == '0) begin
      word_q <= ram_rdata;
    end
  end

  assign pick = word_q[meta2_q.lane*InLaneBits+:InLaneBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      feed_valid_q <= 1'b0;
      feed_first_q <= 1'b0;
      feed_x_q <= '0;
      feed_y_q <= '0;
    end else begin
      feed_valid_q <= meta2_q.valid;
      feed_first_q <= meta2_q.first;
      if (meta2_q.valid) begin
        feed_x_q <= meta2_q.zero ? '0 : pick.x;
        feed_y_q <= meta2_q.zero ? '0 : pick.y;
      end
    end
  end

  assign feed_valid_o = feed_valid_q;
  assign feed_first_o = feed_first_q;
  assign feed_x_o = feed_x_q;
  assign feed_y_o = feed_y_q;

  // Send the block's settings with its first element
  assign block_push_o = active_q && (elem_q == '0);
  assign block_o = '{set: cfg_q.set, shift: cfg_q.shift, last: (block_q == last_block_q)};

  // Assertions
  `JD_PC_BLOCKS_ASSERT(one_bin_per_slot_a, in_valid |=> !in_valid)
  `JD_PC_BLOCKS_ASSERT(sop_at_or_after_slot_a,
                       in_sop |-> (sop_base - slot_i) < in_addr_t'(InLanes))
  `JD_PC_BLOCKS_ASSERT(sop_after_start_a, in_sop |-> !pending_q || fire)
  `JD_PC_BLOCKS_ASSERT(feed_free_at_start_a,
                       fire |-> !active_q || (block_end && block_q == last_block_q))
  `JD_PC_BLOCKS_ASSERT(no_read_on_write_a, !(write_q && read))

  // Check that the block former holds still outside chirp mode
  `JD_PC_BLOCKS_ASSERT(held_a, !chirp_i |=> $stable({base_q, write_q, write_word_q, pending_q,
                                                     pending_count_q, active_q, elem_q, block_q,
                                                     meta1_q, meta2_q, feed_valid_q, feed_x_q,
                                                     feed_y_q}))
  `JD_PC_BLOCKS_ASSERT(no_access_held_a, !chirp_i |-> !(write_q || read))

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_BLOCKS_ASSERT

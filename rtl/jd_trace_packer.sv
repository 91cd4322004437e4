// Trace packer

`ifndef SYNTHESIS
`define JD_TP_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_TP_ASSERT(name, prop)
`endif

module jd_trace_packer (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  jd_pkg::gauge_bin_t     gf_i,
    input  jd_pkg::pulse_counts_t  pulse_counts_i,
    input  jd_pkg::launch_regs_t   launch_regs_i,
    input  jd_pkg::ring_t          ring_i,
    input  jd_pkg::launch_desc_t   launch_desc_i,
    input  jd_pkg::cap_desc_t      cap_desc_i,
    output jd_pkg::axis_t          axis_o,
    input  logic                   axis_ready_i,
    output jd_pkg::packer_events_t packer_events_o,
    output logic                   idle_o
);

  import jd_pkg::*;

  localparam int unsigned FifoDepth = 256;
  localparam int unsigned FifoAddrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = FifoAddrWidth + 1;
  localparam int unsigned FifoWidth = 256;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth) + 1;
  localparam int unsigned Lanes = AxisDataWidth / OutWidth;
  localparam int unsigned LaneWidth = $clog2(Lanes);
  localparam int unsigned LaneBytes = OutWidth / 8;
  localparam int unsigned FieldWidth = 24;
  localparam int unsigned OwedWidth = LenWidth - LaneWidth;
  localparam int unsigned StrobeWidth = 5;
  localparam logic [7:0] TrailerMark = 8'hE5;
  localparam logic [FifoCountWidth-1:0] FifoFull = FifoCountWidth'(FifoDepth);
  localparam int unsigned HeaderCount = 3;
  localparam logic [FifoCountWidth-1:0] HeaderBeats = FifoCountWidth'(HeaderCount);
  localparam logic [OutCountWidth-1:0] OutFull = OutCountWidth'(OutDepth);

  typedef struct packed {
    logic [AxisDataWidth-1:0] data;
    logic [AxisKeepWidth-1:0] keep;
    logic last;
  } beat_t;

  typedef enum logic [2:0] {
    WR_NONE,
    WR_HEADER,
    WR_OWED,
    WR_HOLD,
    WR_TRAILER
  } write_sel_e;

  // Store the descriptors by ring index
  launch_desc_t launch_store_q[RingDepth];
  align_t align_store_q[RingDepth];
  logic [RingDepth-1:0] launch_fresh_q;
  logic [RingDepth-1:0] align_fresh_q;

  always_ff @(posedge clk_i) begin
    if (launch_desc_i.valid) begin
      launch_store_q[launch_desc_i.ring_idx] <= launch_desc_i;
    end
    if (cap_desc_i.valid) begin
      align_store_q[cap_desc_i.ring_idx] <= cap_desc_i.align;
    end
  end

  // Trace state
  logic open_q;
  logic active_q;
  logic done_q;
  ring_idx_t trace_idx_q;
  logic [1:0] header_left_q;
  logic [1:0] header_next_q;
  beat_t header_q[HeaderCount];
  logic [LaneWidth-1:0] lane_q;
  logic [AxisDataWidth-1:0] pack_q;
  len_t skip_q;
  len_t left_q;
  len_t step_q;
  len_t count_stream_q;
  len_t count_edge_q;
  len_t count_faded_q;
  len_t count_ovr_q;
  logic hold_valid_q;
  beat_t hold_q;
  logic [OwedWidth-1:0] owed_q;
  logic [FieldWidth-1:0] lost_q;
  logic [StrobeWidth-1:0] strobes_q;

  // FIFO state
  logic [FifoCountWidth-1:0] used_q;
  logic [FifoAddrWidth-1:0] write_ptr_q;
  logic [FifoAddrWidth-1:0] read_ptr_q;
  logic read_pending_q;
  beat_t out_q[OutDepth];
  logic [OutCountWidth-1:0] out_count_q;
  logic out_valid_q;

  // Pick this cycle's FIFO write
  write_sel_e write_sel;
  logic fifo_room;
  logic write_any;
  logic write_trailer;
  logic write_hold;

  assign fifo_room = (used_q != FifoFull);

  always_comb begin
    write_sel = WR_NONE;
    if (fifo_room) begin
      if (header_left_q != '0) begin
        write_sel = WR_HEADER;
      end else if (owed_q != '0) begin
        write_sel = WR_OWED;
      end else if (hold_valid_q) begin
        write_sel = WR_HOLD;
      end else if (open_q && done_q) begin
        write_sel = WR_TRAILER;
      end
    end
  end

  assign write_any = (write_sel != WR_NONE);
  assign write_trailer = (write_sel == WR_TRAILER);
  assign write_hold = (write_sel == WR_HOLD);

  // Decide at the first bin whether the trace starts
  logic sop_in;
  logic start;
  logic skip;
  logic take;
  logic [FifoCountWidth-1:0] free_after_write;

  assign sop_in = gf_i.hdr.valid && gf_i.hdr.sop;
  assign free_after_write = FifoFull - used_q - FifoCountWidth'(write_any);
  assign start = sop_in && (!open_q || write_trailer) && (free_after_write >= HeaderBeats);
  assign skip = sop_in && !start;
  assign take = gf_i.hdr.valid && (gf_i.hdr.sop ? start : active_q);

  // Build the header from the descriptors and the ring entry
  ring_entry_t ring_entry;
  launch_desc_t launch_entry;
  beat_t header0;
  beat_t header1;
  beat_t header2;
  logic [7:0] header_flags;
  logic [ChirpBinsWidth+CompBinsWidth+1:0] chirp_fields;

  assign ring_entry = ring_i[gf_i.hdr.ring_idx];
  assign launch_entry = launch_store_q[gf_i.hdr.ring_idx];
  assign header_flags = {
    3'b000,
    ring_entry.hp_reset,
    ring_entry.reinit,
    launch_entry.ref_lost,
    launch_entry.holdover,
    launch_entry.locked
  };

  // Describe the chirp in chirp mode only, so a gate-mode header is unchanged
  assign chirp_fields = (launch_regs_i.launch_mode == LAUNCH_CHIRP) ? {
    ring_entry.cfg.comp_bins, ring_entry.cfg.chirp_bins, ring_entry.cfg.comp_set, 1'b1
  } : '0;

  always_comb begin
    header0.data = {
      launch_entry.sec, launch_entry.pulse_index, header_flags, TraceVersion, TraceMagic
    };
    header0.keep = '1;
    header0.last = 1'b0;
    header1.data = {
      1'b0,
      ring_entry.cfg.trace_count,
      ring_entry.cfg.win_length,
      ring_entry.cfg.win_offset,
      ring_entry.cfg.gauge,
      ring_entry.cfg.hp_k,
      ring_entry.cfg.avg_log2,
      ring_entry.cfg.out_mode,
      align_store_q[gf_i.hdr.ring_idx],
      launch_entry.residual,
      launch_entry.ns
    };
    header1.keep = '1;
    header1.last = 1'b0;
    header2.data = AxisDataWidth'({
      chirp_fields, ring_entry.cfg.trace_stride, ring_entry.cfg.trace_start
    });
    header2.keep = '1;
    header2.last = 1'b0;
  end

  // Select bins start + i * stride by counting down the gap to the next one
  len_t gap;
  len_t left;
  len_t step;
  logic pick;
  logic last_pick;

  assign gap = gf_i.hdr.sop ? ring_entry.cfg.trace_start : skip_q;
  assign left = gf_i.hdr.sop ? ring_entry.cfg.trace_count : left_q;
  assign step = gf_i.hdr.sop ? ring_entry.cfg.trace_stride - len_t'(1) : step_q;
  assign pick = take && (gap == '0) && (left != '0);
  assign last_pick = pick && (left == len_t'(1));

  // Pack samples into lanes
  logic [LaneWidth-1:0] lane;
  logic [AxisDataWidth-1:0] pack_next;
  logic beat_done;
  logic [AxisKeepWidth-1:0] beat_keep;
  beat_t beat_new;
  logic owe;

  assign lane = gf_i.hdr.sop ? '0 : lane_q;
  assign beat_done = pick && ((lane == LaneWidth'(Lanes - 1)) || last_pick);
  assign owe = beat_done && hold_valid_q && !write_hold;

  always_comb begin
    pack_next = (lane == '0) ? '0 : pack_q;
    pack_next[32'(lane)*OutWidth+:OutWidth] = $unsigned(gf_i.value);
    beat_keep = '0;
    for (int unsigned i = 0; i < Lanes; i++) begin
      if (LaneWidth'(i) <= lane) begin
        beat_keep[LaneBytes*i+:LaneBytes] = '1;
      end
    end
    beat_new.data = pack_next;
    beat_new.keep = beat_keep;
    beat_new.last = 1'b0;
  end

  // Trace control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      active_q <= 1'b0;
      done_q <= 1'b0;
      trace_idx_q <= '0;
      header_left_q <= '0;
      header_next_q <= '0;
      lane_q <= '0;
      skip_q <= '0;
      left_q <= '0;
      step_q <= '0;
      count_stream_q <= '0;
      count_edge_q <= '0;
      count_faded_q <= '0;
      count_ovr_q <= '0;
      hold_valid_q <= 1'b0;
      owed_q <= '0;
      lost_q <= '0;
      strobes_q <= '0;
      launch_fresh_q <= '0;
      align_fresh_q <= '0;
    end else begin
      // Open and close
      if (start) begin
        open_q <= 1'b1;
        active_q <= 1'b1;
        done_q <= 1'b0;
        trace_idx_q <= gf_i.hdr.ring_idx;
        header_left_q <= 2'(HeaderCount);
        header_next_q <= '0;
        lost_q <= '0;
        step_q <= step;
      end else if (write_trailer) begin
        open_q <= 1'b0;
      end

      // Header beats
      if (write_sel == WR_HEADER) begin
        header_left_q <= header_left_q - 2'd1;
        header_next_q <= header_next_q + 2'd1;
      end

      // Walk the selection
      if (take) begin
        left_q <= left - len_t'(pick);
        if (pick) begin
          skip_q <= step;
        end else if (gap != '0) begin
          skip_q <= gap - len_t'(1);
        end
        if (gf_i.hdr.eop) begin
          active_q <= 1'b0;
        end
      end

      // Pack the selected samples
      if (pick) begin
        lane_q <= beat_done ? '0 : lane + 1'b1;
      end
      if (last_pick) begin
        done_q <= 1'b1;
      end

      // Count the flags of the selected bins
      if (start) begin
        count_stream_q <= len_t'(pick && gf_i.stream_invalid);
        count_edge_q <= len_t'(pick && gf_i.edge_invalid);
        count_faded_q <= len_t'(pick && gf_i.faded);
        count_ovr_q <= len_t'(pick && gf_i.ovr);
      end else if (pick) begin
        count_stream_q <= count_stream_q + len_t'(gf_i.stream_invalid);
        count_edge_q <= count_edge_q + len_t'(gf_i.edge_invalid);
        count_faded_q <= count_faded_q + len_t'(gf_i.faded);
        count_ovr_q <= count_ovr_q + len_t'(gf_i.ovr);
      end

      // Hold the complete beat or owe the older one
      if (beat_done) begin
        hold_valid_q <= 1'b1;
      end else if (write_hold) begin
        hold_valid_q <= 1'b0;
      end
      owed_q <= owed_q + OwedWidth'(owe) - OwedWidth'(write_sel == WR_OWED);
      if (owe) begin
        lost_q <= lost_q + FieldWidth'(Lanes);
      end

      // One host-loss strobe per owed sample
      strobes_q <= strobes_q + (owe ? StrobeWidth'(Lanes) : '0) - StrobeWidth'(strobes_q != '0);

      // Track descriptor freshness for the assertions
      if (launch_desc_i.valid) begin
        launch_fresh_q[launch_desc_i.ring_idx] <= 1'b1;
      end
      if (cap_desc_i.valid) begin
        align_fresh_q[cap_desc_i.ring_idx] <= 1'b1;
      end
      if (start) begin
        launch_fresh_q[gf_i.hdr.ring_idx] <= 1'b0;
        align_fresh_q[gf_i.hdr.ring_idx]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      header_q[0] <= header0;
      header_q[1] <= header1;
      header_q[2] <= header2;
    end
    if (pick) begin
      pack_q <= pack_next;
    end
    if (beat_done) begin
      hold_q <= beat_new;
    end
  end

  // Form the beat to write
  beat_t owed_beat;
  beat_t trailer_beat;
  beat_t write_beat;

  always_comb begin
    owed_beat.data = {Lanes{InvalidCode}};
    owed_beat.keep = '1;
    owed_beat.last = 1'b0;
    trailer_beat.data = {
      TrailerMark,
      lost_q,
      FieldWidth'(count_ovr_q),
      FieldWidth'(count_faded_q),
      FieldWidth'(count_edge_q),
      FieldWidth'(count_stream_q)
    };
    trailer_beat.keep = '1;
    trailer_beat.last = 1'b1;
    case (write_sel)
      WR_HEADER: write_beat = header_q[header_next_q];
      WR_OWED:   write_beat = owed_beat;
      WR_HOLD:   write_beat = hold_q;
      default:   write_beat = trailer_beat;
    endcase
  end

  // Share the FIFO port
  // A write takes the port when one is due, and a read uses any other cycle.
  logic read_issue;
  logic ram_ce;
  logic [FifoAddrWidth-1:0] ram_addr;
  logic [FifoWidth-1:0] ram_wdata;
  logic [FifoWidth-1:0] ram_rdata;
  beat_t read_beat;

  assign read_issue = !write_any && (used_q != '0) &&
      ((out_count_q + OutCountWidth'(read_pending_q)) < OutFull);
  assign ram_ce = write_any || read_issue;
  assign ram_addr = write_any ? write_ptr_q : read_ptr_q;
  assign ram_wdata = FifoWidth'(write_beat);
  assign read_beat = ram_rdata[$bits(beat_t)-1:0];

  jd_ram_sp #(
      .Words(FifoDepth),
      .Bits (FifoWidth)
  ) u_fifo_ram (
      .clk_i(clk_i),
      .ce_i(ram_ce),
      .we_i(write_any),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      used_q <= used_q + FifoCountWidth'(write_any) - FifoCountWidth'(read_issue);
      if (write_any) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      read_pending_q <= read_issue;
    end
  end

  // Keep the head in entry 0 so TDATA comes from a register
  logic pop;
  logic [OutCountWidth-1:0] out_count_next;
  logic [OutCountWidth-1:0] push_slot;

  assign pop = out_valid_q && axis_ready_i;
  assign out_count_next = out_count_q - OutCountWidth'(pop) + OutCountWidth'(read_pending_q);
  assign push_slot = out_count_q - OutCountWidth'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      out_valid_q <= 1'b0;
    end else begin
      out_count_q <= out_count_next;
      out_valid_q <= (out_count_next != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < OutDepth; i++) begin
      if (read_pending_q && push_slot == OutCountWidth'(i)) begin
        out_q[i] <= read_beat;
      end else if (pop && i + 1 < OutDepth) begin
        out_q[i] <= out_q[i+1];
      end
    end
  end

  assign axis_o.valid = out_valid_q;
  assign axis_o.data  = out_q[0].data;
  assign axis_o.keep  = out_q[0].keep;
  assign axis_o.last  = out_q[0].last;

  // Register the events
  packer_events_t events_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q.trace_skipped <= skip;
      events_q.host_lost <= (strobes_q != '0);
    end
  end

  assign packer_events_o = events_q;
  assign idle_o = !open_q;

  // Sink the fields this unit does not need
  logic unused_fields;

  assign unused_fields = ^{
    ring_entry.valid,
    ring_entry.seq,
    launch_entry.valid,
    launch_entry.ring_idx,
    launch_regs_i.dac_latency,
    ram_rdata[FifoWidth-1:$bits(
      beat_t
  )]};

  // Assertions
  logic frame_open_q;
  logic whole_q;
  len_t next_bin_q;
  len_t stride_q;
  len_t expected_bin;
  logic whole_window;
  logic counts_due;
  logic counts_equal;

  assign expected_bin = gf_i.hdr.sop ? ring_entry.cfg.trace_start : next_bin_q;
  assign whole_window = ring_entry.cfg.trace_start == '0 && ring_entry.cfg.trace_stride == len_t'(1)
      && ring_entry.cfg.trace_count == ring_entry.cfg.win_length;
  assign counts_due = pulse_counts_i.valid && whole_q && pulse_counts_i.ring_idx == trace_idx_q;
  assign counts_equal = count_stream_q == pulse_counts_i.stream_invalid
      && count_edge_q == pulse_counts_i.edge_invalid && count_faded_q == pulse_counts_i.faded
      && count_ovr_q == pulse_counts_i.ovr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_open_q <= 1'b0;
      whole_q <= 1'b0;
      next_bin_q <= '0;
      stride_q <= '0;
    end else begin
      if (write_sel == WR_HEADER && header_next_q == '0) begin
        frame_open_q <= 1'b1;
      end else if (write_trailer) begin
        frame_open_q <= 1'b0;
      end
      if (start) begin
        whole_q  <= whole_window;
        stride_q <= ring_entry.cfg.trace_stride;
      end else if (counts_due) begin
        whole_q <= 1'b0;
      end
      if (start && !pick) begin
        next_bin_q <= ring_entry.cfg.trace_start;
      end else if (pick) begin
        next_bin_q <= expected_bin + (gf_i.hdr.sop ? ring_entry.cfg.trace_stride : stride_q);
      end
    end
  end

  `JD_TP_ASSERT(a_axis_hold, axis_o.valid && !axis_ready_i |=> axis_o.valid)
  `JD_TP_ASSERT(a_axis_stable, axis_o.valid && !axis_ready_i |=> $stable(axis_o.data) && $stable
                               (axis_o.keep) && $stable(axis_o.last))
  `JD_TP_ASSERT(a_closed_before_header,
                write_sel == WR_HEADER && header_next_q == '0 |-> !frame_open_q)
  `JD_TP_ASSERT(a_trailer_in_frame, write_trailer |-> frame_open_q)
  `JD_TP_ASSERT(a_fifo_write_room, write_any |-> used_q < FifoFull)
  `JD_TP_ASSERT(a_fifo_read_data, read_issue |-> used_q != '0)
  `JD_TP_ASSERT(a_out_no_overflow, read_pending_q |-> push_slot < OutFull)
  `JD_TP_ASSERT(a_bin_slot, gf_i.hdr.valid |=> !gf_i.hdr.valid)
  `JD_TP_ASSERT(a_pulse_complete, sop_in |-> !active_q)
  `JD_TP_ASSERT(a_selection_legal,
                start |-> ring_entry.cfg.trace_count != '0 && ring_entry.cfg.trace_stride != '0)
  `JD_TP_ASSERT(a_selected_bin, pick |-> len_t'(gf_i.hdr.bin) == expected_bin)
  `JD_TP_ASSERT(a_trace_complete, take && gf_i.hdr.eop |-> last_pick || done_q)
  `JD_TP_ASSERT(a_whole_window_counts, counts_due |-> counts_equal)
  `JD_TP_ASSERT(a_descriptors_fresh,
                start |-> launch_fresh_q[gf_i.hdr.ring_idx] && align_fresh_q[gf_i.hdr.ring_idx])
  `JD_TP_ASSERT(a_strobe_backlog, strobes_q < StrobeWidth'(2 * Lanes))

endmodule

`undef JD_TP_ASSERT

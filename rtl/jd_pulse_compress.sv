// Pulse compressor

`ifndef SYNTHESIS
`define JD_PC_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_PC_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pulse_compress (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Only the launch mode is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  jd_pkg::launch_regs_t                        launch_regs_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        odd_cycle_i,
    input  jd_pkg::ring_t                               ring_i,
    input  jd_pkg::dc_bin_t                             dc_i,
    input  logic                                        dc_unsettled_i,
    input  jd_pkg::h_wr_t                               h_wr_i,
    output jd_pkg::dc_bin_t                             pc_o,
    output logic                 [jd_pkg::CompSets-1:0] comp_busy_o,
    output jd_pkg::comp_events_t                        comp_events_o,
    output logic                                        idle_o
);

  import jd_pkg::*;
  import jd_pc_sched_pkg::*;
  import jd_pc_pkg::FwdInWidth;
  import jd_pc_pkg::FwdOutWidth;
  import jd_pc_pkg::FwdFrac;
  import jd_pc_pkg::InvInWidth;
  import jd_pc_pkg::InvOutWidth;
  import jd_pc_pkg::InvFrac;

  localparam int unsigned BlockQueueDepth = 4;

  // The output buffer holds one hop, so every pair must be written before its read and read
  // before the next block writes it again
  if (OutWrite0 + 1 > ReadStart) begin : g_write_late
    $error(
        "jd_pulse_compress: output pairs are written after %0d, read from %0d", OutWrite0, ReadStart
    );
  end
  localparam int unsigned LastPairWrite = OutWrite0 + 2 * CompHop + 2 * (OutWords - 1);
  localparam int unsigned LastPairRead = ReadStart + 4 * (OutWords - 1);

  if (LastPairWrite <= LastPairRead) begin : g_write_early
    $error("jd_pulse_compress: the next block overwrites the output buffer before it is read");
  end

  logic chirp;
  logic en_q;
  logic [CycleWidth-1:0] cycle_q;

  logic feed_valid;
  logic feed_first;
  cplx_t feed_x;
  cplx_t feed_y;
  logic block_push;
  block_desc_t block_in;
  block_desc_t block_head;
  logic block_empty;
  logic block_pop;

  logic fwd_valid;
  logic fwd_first;
  logic fwd_y_valid;
  logic fwd_y_first;
  fwd_word_t fwd_x_re;
  fwd_word_t fwd_x_im;
  fwd_word_t fwd_y_re;
  fwd_word_t fwd_y_im;

  logic h_read;
  logic h_set;
  logic [HAddrWidth-1:0] h_addr;
  h_coef_t h_coef;
  logic last_read;
  logic last_set;

  logic spec_valid;
  logic spec_first;
  inv_in_t z_x_re;
  inv_in_t z_x_im;
  inv_in_t z_y_re;
  inv_in_t z_y_im;

  logic inv_valid;
  logic inv_first;
  logic inv_y_valid;
  logic inv_y_first;
  inv_out_t inv_x_re;
  inv_out_t inv_x_im;
  inv_out_t inv_y_re;
  inv_out_t inv_y_im;

  bin_hdr_t cmd;
  logic buf_read;
  logic [OutAddrWidth-1:0] buf_addr;
  logic flag_read;
  logic [SlotWidth-1:0] flag_addr;
  comp_bin_t pair_even;
  comp_bin_t pair_odd;
  bin_flags_t flags;
  dc_bin_t pc;
  comp_events_t events;
  logic out_eop;
  logic [CompSets-1:0] busy;
  logic idle;

  assign chirp = (launch_regs_i.launch_mode == LAUNCH_CHIRP);

  // Follow the launch mode at the end of even cycles only, so that the unit always stops for an
  // even number of cycles and the cycle count keeps the parity of the sample path. The parity comes
  // from the capture, so that no register of this unit toggles while it is held. The unit is idle
  // once the last bin has left, but the inverse engines still give the discarded half of the last
  // block, so the unit stops only after that. The enable is set in reset, so that a bin in the
  // first cycle after reset is taken in chirp mode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= 1'b1;
    end else if (!odd_cycle_i) begin
      en_q <= chirp || inv_valid;
    end
  end

  // Count cycles to time-stamp the pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (en_q) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Form the blocks
  jd_pc_blocks u_blocks (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .chirp_i     (chirp),
      .slot_i      (cycle_q[InAddrWidth:1]),
      .hdr_i       (dc_i.hdr),
      .x_i         (dc_i.x),
      .y_i         (dc_i.y),
      .ring_i      (ring_i),
      .feed_valid_o(feed_valid),
      .feed_first_o(feed_first),
      .feed_x_o    (feed_x),
      .feed_y_o    (feed_y),
      .block_push_o(block_push),
      .block_o     (block_in)
  );

  jd_pc_queue #(
      .Width($bits(block_desc_t)),
      .Depth(BlockQueueDepth)
  ) u_block_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (block_push),
      .data_i (block_in),
      .pop_i  (block_pop),
      .data_o (block_head),
      .empty_o(block_empty)
  );

  // Forward transforms
  jd_pc_fft #(
      .Length  (CompLength),
      .Inverse (1'b0),
      .InWidth (FwdInWidth),
      .OutWidth(FwdOutWidth),
      .FracBits(FwdFrac)
  ) u_fwd_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(feed_valid),
      .first_i(feed_first),
      .re_i   (feed_x.i),
      .im_i   (feed_x.q),
      .valid_o(fwd_valid),
      .first_o(fwd_first),
      .re_o   (fwd_x_re),
      .im_o   (fwd_x_im)
  );

  jd_pc_fft #(
      .Length  (CompLength),
      .Inverse (1'b0),
      .InWidth (FwdInWidth),
      .OutWidth(FwdOutWidth),
      .FracBits(FwdFrac)
  ) u_fwd_y (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(feed_valid),
      .first_i(feed_first),
      .re_i   (feed_y.i),
      .im_i   (feed_y.q),
      .valid_o(fwd_y_valid),
      .first_o(fwd_y_first),
      .re_o   (fwd_y_re),
      .im_o   (fwd_y_im)
  );

  // Multiply by H
  jd_pc_hmem u_hmem (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .h_wr_i     (h_wr_i),
      .read_en_i  (en_q),
      .read_i     (h_read),
      .read_set_i (h_set),
      .read_addr_i(h_addr),
      .coef_o     (h_coef)
  );

  jd_pc_spec u_spec (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .en_i         (en_q),
      .valid_i      (fwd_valid),
      .first_i      (fwd_first),
      .x_re_i       (fwd_x_re),
      .x_im_i       (fwd_x_im),
      .y_re_i       (fwd_y_re),
      .y_im_i       (fwd_y_im),
      .block_i      (block_head),
      .block_empty_i(block_empty),
      .block_pop_o  (block_pop),
      .h_read_o     (h_read),
      .h_set_o      (h_set),
      .h_addr_o     (h_addr),
      .coef_i       (h_coef),
      .valid_o      (spec_valid),
      .first_o      (spec_first),
      .x_re_o       (z_x_re),
      .x_im_o       (z_x_im),
      .y_re_o       (z_y_re),
      .y_im_o       (z_y_im),
      .last_read_o  (last_read),
      .last_set_o   (last_set)
  );

  // Inverse transforms
  jd_pc_fft #(
      .Length  (CompLength),
      .Inverse (1'b1),
      .InWidth (InvInWidth),
      .OutWidth(InvOutWidth),
      .FracBits(InvFrac)
  ) u_inv_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(spec_valid),
      .first_i(spec_first),
      .re_i   (z_x_re),
      .im_i   (z_x_im),
      .valid_o(inv_valid),
      .first_o(inv_first),
      .re_o   (inv_x_re),
      .im_o   (inv_x_im)
  );

  jd_pc_fft #(
      .Length  (CompLength),
      .Inverse (1'b1),
      .InWidth (InvInWidth),
      .OutWidth(InvOutWidth),
      .FracBits(InvFrac)
  ) u_inv_y (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(spec_valid),
      .first_i(spec_first),
      .re_i   (z_y_re),
      .im_i   (z_y_im),
      .valid_o(inv_y_valid),
      .first_o(inv_y_first),
      .re_o   (inv_y_re),
      .im_o   (inv_y_im)
  );

  // Round and buffer the kept outputs
  jd_pc_outbuf u_outbuf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .en_i       (en_q),
      .cycle_i    (cycle_q),
      .valid_i    (inv_valid),
      .first_i    (inv_first),
      .x_re_i     (inv_x_re),
      .x_im_i     (inv_x_im),
      .y_re_i     (inv_y_re),
      .y_im_i     (inv_y_im),
      .read_i     (buf_read),
      .read_addr_i(buf_addr),
      .even_o     (pair_even),
      .odd_o      (pair_odd)
  );

  // Flags and pulse events
  jd_pc_flags u_flags (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chirp_i       (chirp),
      .slot_i        (cycle_q[CycleWidth-1:1]),
      .valid_i       (dc_i.hdr.valid),
      .sop_i         (dc_i.hdr.sop),
      .eop_i         (dc_i.hdr.eop),
      .ring_idx_i    (dc_i.hdr.ring_idx),
      .ovr_i         (dc_i.ovr),
      .dc_unsettled_i(dc_unsettled_i),
      .ring_i        (ring_i),
      .read_i        (flag_read),
      .read_addr_i   (flag_addr),
      .flags_o       (flags)
  );

  jd_pc_events u_events (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .chirp_i    (chirp),
      .cycle_i    (cycle_q),
      .valid_i    (dc_i.hdr.valid),
      .sop_i      (dc_i.hdr.sop),
      .ring_idx_i (dc_i.hdr.ring_idx),
      .ring_i     (ring_i),
      .last_read_i(last_read),
      .last_set_i (last_set),
      .out_eop_i  (out_eop),
      .cmd_o      (cmd),
      .buf_read_o (buf_read),
      .buf_addr_o (buf_addr),
      .flag_read_o(flag_read),
      .flag_addr_o(flag_addr),
      .busy_o     (busy),
      .idle_o     (idle)
  );

  jd_pc_output u_output (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .en_i    (en_q),
      .cmd_i   (cmd),
      .even_i  (pair_even),
      .odd_i   (pair_odd),
      .flags_i (flags),
      .pc_o    (pc),
      .events_o(events),
      .eop_o   (out_eop)
  );

  // Pass the bins straight through in gate mode
  assign pc_o = chirp ? pc : dc_i;
  assign comp_busy_o = chirp ? busy : '0;
  assign comp_events_o = chirp ? events : '0;
  assign idle_o = chirp ? idle : 1'b1;

  // Assertions
  `JD_PC_ASSERT(gate_bypass_a,
                !chirp |-> pc_o == dc_i && comp_busy_o == '0 && comp_events_o == '0 && idle_o)
  `JD_PC_ASSERT(
      engines_in_lockstep_a,
      fwd_y_valid == fwd_valid && fwd_y_first == fwd_first && inv_y_valid == inv_valid && inv_y_first == inv_first)

  // Check that the unit stops and starts only while empty, that it takes no bin while stopped, and
  // that the cycle count keeps the parity of the cycle
  `JD_PC_ASSERT(stop_when_idle_a, $fell(en_q) |-> $past(idle))
  `JD_PC_ASSERT(no_bin_held_a, chirp && dc_i.hdr.valid |-> en_q)
  `JD_PC_ASSERT(parity_kept_a, en_q |-> cycle_q[0] == odd_cycle_i)
  `JD_PC_ASSERT(held_a, !en_q |=> $stable({cycle_q, pc, events, busy, idle}))
  `JD_PC_ASSERT(enable_held_a, !en_q && !chirp |=> !en_q)
  `JD_PC_ASSERT(engines_held_a, !en_q |-> !feed_valid && !fwd_valid && !spec_valid && !inv_valid)

`ifndef SYNTHESIS
  // Check every bin's latency against the cycle of its own pulse's bin 0. The look-ahead bins
  // of the longest window count past the width of the bin number, so the input is checked from
  // bin to bin.
  int unsigned sim_cycle;
  int unsigned in_last;
  int unsigned out_starts[$];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sim_cycle <= 0;
      in_last   <= 0;
      out_starts.delete();
    end else begin
      sim_cycle <= sim_cycle + 1;
      if (chirp && dc_i.hdr.valid) begin
        in_last <= sim_cycle;
      end
      if (chirp && dc_i.hdr.valid && dc_i.hdr.sop) begin
        out_starts.push_back(sim_cycle);
      end
      if (chirp && pc.hdr.valid && pc.hdr.eop && out_starts.size() != 0) begin
        void'(out_starts.pop_front());
      end
    end
  end

  `JD_PC_ASSERT(input_on_schedule_a,
                (chirp && dc_i.hdr.valid && !dc_i.hdr.sop) |-> sim_cycle == in_last + 2)
  `JD_PC_ASSERT(output_has_pulse_a, (chirp && pc.hdr.valid) |-> out_starts.size() != 0)
  `JD_PC_ASSERT(
      latency_exact_a,
      (chirp && pc.hdr.valid && out_starts.size() != 0) |-> sim_cycle == out_starts[0] + 2 * int'(pc.hdr.bin) + UnitLatency)
`endif

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_PC_ASSERT

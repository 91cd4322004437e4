// ADC capture

`ifndef SYNTHESIS
`define JD_CAP_ASSERT(label, prop) \
  label : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
`define JD_CAP_ASSERT(label, prop)
`endif

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_adc_capture (
    input  logic                                                              clk_i,
    input  logic                                                              rst_ni,
    input  logic                 [jd_pkg::AdcLanes-1:0][jd_pkg::AdcWidth-1:0] adc_x_i,
    input  logic                 [jd_pkg::AdcLanes-1:0][jd_pkg::AdcWidth-1:0] adc_y_i,
    input  jd_pkg::cap_regs_t                                                 cap_regs_i,
    input  jd_pkg::launch_regs_t                                              launch_regs_i,
    input  jd_pkg::ring_t                                                     ring_i,
    input  jd_pkg::launch_t                                                   launch_i,
    output jd_pkg::adc_beat_t                                                 adc_o,
    output jd_pkg::cap_desc_t                                                 cap_desc_o,
    output jd_pkg::cap_status_t                                               cap_status_o,
    output jd_pkg::cap_events_t                                               cap_events_o,
    output logic                                                              odd_cycle_o,
    output logic                                                              idle_o
);

  import jd_pkg::*;

  localparam int unsigned DelayWidth = OffsetWidth + 3;
  localparam int unsigned WaitWidth = DelayWidth - SerBinWidth;
  localparam int unsigned GuardWidth = 11;
  localparam logic [GuardWidth-1:0] GuardCycles = GuardWidth'(2 * CompHop);

  logic [AdcLanes-1:0][AdcWidth-1:0] x_raw_q;
  logic [AdcLanes-1:0][AdcWidth-1:0] y_raw_q;
  logic signed [AdcLanes-1:0][TrimWidth-1:0] x_trim;
  logic signed [AdcLanes-1:0][TrimWidth-1:0] y_trim;
  logic [2*AdcLanes-1:0] sample_ovr;

  launch_t launch_q;
  logic [DelayWidth-1:0] delay;
  logic pending_q;
  logic [WaitWidth-1:0] wait_q;
  logic [SerBinWidth-1:0] phase_low_q;
  ring_idx_t pending_ring_q;
  len_t pending_length_q;
  ring_idx_t latest_ring_q;
  logic chirp;
  len_t launch_length;
  logic [GuardWidth-1:0] guard_q;

  logic first_q;
  logic open_q;
  logic sop_hold_q;
  logic eop_hold_q;
  len_t left_q;
  ring_idx_t ring_q;
  align_t align_q;
  logic start;
  logic overlap;
  logic live_launch;
  logic take_launch;
  logic refuse_launch;
  logic overlap_q;
  align_t start_align;
  side_t side;
  side_t side_q;
  side_t side_out_q;
  logic descriptor_q;
  logic descriptor_out_q;
  logic [1:0] first_delay_q;
  logic ovr_prev_q;
  logic ovr_bin_q;
  logic idle_q;

  logic tp_lock_x;
  logic tp_lock_y;
  logic [CountWidth-1:0] tp_count_x;
  logic [CountWidth-1:0] tp_count_y;
  logic tp_error_x;
  logic tp_error_y;
  logic tp_error_q;
  logic unused;

  // Register the converter words
  always_ff @(posedge clk_i) begin
    x_raw_q <= adc_x_i;
    y_raw_q <= adc_y_i;
  end

  // Trim every sample
  for (genvar lane = 0; lane < AdcLanes; lane++) begin : g_lane
    jd_cap_trim u_trim_x (
        .clk_i   (clk_i),
        .code_i  (x_raw_q[lane]),
        .offset_i(cap_regs_i.x_offset),
        .gain_i  (cap_regs_i.x_gain),
        .sample_o(x_trim[lane]),
        .ovr_o   (sample_ovr[lane])
    );

    jd_cap_trim u_trim_y (
        .clk_i   (clk_i),
        .code_i  (y_raw_q[lane]),
        .offset_i(cap_regs_i.y_offset),
        .gain_i  (cap_regs_i.y_gain),
        .sample_o(y_trim[lane]),
        .ovr_o   (sample_ovr[AdcLanes+lane])
    );
  end

  // Check the test patterns
  jd_cap_tp_check u_tp_x (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cap_regs_i.tp_enable),
      .prbs_i  (cap_regs_i.tp_prbs),
      .clear_i (cap_regs_i.tp_clear),
      .codes_i (x_raw_q),
      .locked_o(tp_lock_x),
      .count_o (tp_count_x),
      .error_o (tp_error_x)
  );

  jd_cap_tp_check u_tp_y (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cap_regs_i.tp_enable),
      .prbs_i  (cap_regs_i.tp_prbs),
      .clear_i (cap_regs_i.tp_clear),
      .codes_i (y_raw_q),
      .locked_o(tp_lock_y),
      .count_o (tp_count_y),
      .error_o (tp_error_y)
  );

  // Take in a launch and compute the window start. The count is in cycles of
  // the sideband stage, which follows the port by three cycles. A launch that
  // finds another still pending is refused, unless the pending one leaves in
  // the same cycle.
  assign delay = DelayWidth'({ring_i[launch_q.ring_idx].cfg.win_offset, 2'b00})
      + DelayWidth'({1'b1, launch_q.ser_bin});

  assign live_launch = launch_q.valid && ring_i[launch_q.ring_idx].cfg.win_length != '0;

  // Add the compressor's look-ahead bins in chirp mode
  assign chirp = launch_regs_i.launch_mode == LAUNCH_CHIRP;
  assign launch_length = chirp ? ring_i[launch_q.ring_idx].cfg.win_length
      + len_t'(ring_i[launch_q.ring_idx].cfg.comp_bins) - 1'b1
      : ring_i[launch_q.ring_idx].cfg.win_length;
  assign take_launch = live_launch && (!pending_q || start);
  assign refuse_launch = live_launch && pending_q && !start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= '0;
      pending_q <= 1'b0;
      wait_q <= '0;
      phase_low_q <= '0;
      pending_ring_q <= '0;
      pending_length_q <= '0;
      latest_ring_q <= '0;
    end else begin
      launch_q <= launch_i;
      if (live_launch) begin
        latest_ring_q <= launch_q.ring_idx;
      end
      if (take_launch) begin
        pending_q <= 1'b1;
        wait_q <= delay[DelayWidth-1:SerBinWidth];
        phase_low_q <= delay[SerBinWidth-1:0];
        pending_ring_q <= launch_q.ring_idx;
        pending_length_q <= launch_length;
      end else if (start) begin
        pending_q <= 1'b0;
      end else if (pending_q) begin
        wait_q <= wait_q - 1'b1;
      end
    end
  end

  // Open the window at the slot that holds its start, or drop it while the
  // previous window is still open
  assign start = pending_q && first_q && (wait_q <= WaitWidth'(1));
  assign overlap = start && (open_q || (chirp && guard_q != '0));
  assign start_align = {wait_q[0], phase_low_q};

  always_comb begin
    // Outside a window, announce the latest launch, refused or not, so that the NCO can take its
    // increment early
    side = '{win: 1'b0, sop: 1'b0, eop: 1'b0, ring_idx: latest_ring_q, align: align_q};
    if (start && !overlap) begin
      side = '{
          win: 1'b1,
          sop: 1'b1,
          eop: pending_length_q == len_t'(1),
          ring_idx: pending_ring_q,
          align: start_align
      };
    end else if (open_q) begin
      side.win = 1'b1;
      side.ring_idx = ring_q;
      side.sop = !first_q && sop_hold_q;
      side.eop = first_q ? (left_q == len_t'(1)) : eop_hold_q;
    end
  end

  // Keep the compressor's hop after a chirp-mode window closed for the overlap check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else if (chirp && open_q && !first_q && eop_hold_q) begin
      guard_q <= GuardCycles;
    end else if (guard_q != '0) begin
      guard_q <= guard_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      open_q <= 1'b0;
      sop_hold_q <= 1'b0;
      eop_hold_q <= 1'b0;
      left_q <= '0;
      ring_q <= '0;
      align_q <= '0;
    end else begin
      first_q <= !first_q;
      if (start && !overlap) begin
        open_q <= 1'b1;
        sop_hold_q <= 1'b1;
        eop_hold_q <= pending_length_q == len_t'(1);
        left_q <= pending_length_q - 1'b1;
        ring_q <= pending_ring_q;
        align_q <= start_align;
      end else if (open_q && first_q) begin
        eop_hold_q <= left_q == len_t'(1);
        left_q <= left_q - 1'b1;
      end else if (open_q) begin
        sop_hold_q <= 1'b0;
        open_q <= !eop_hold_q;
      end
    end
  end

  // Carry the sideband with the samples
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= '0;
      side_out_q <= '0;
      descriptor_q <= 1'b0;
      descriptor_out_q <= 1'b0;
      first_delay_q <= '0;
    end else begin
      side_q <= side;
      side_out_q <= side_q;
      descriptor_q <= start && !overlap;
      descriptor_out_q <= descriptor_q;
      first_delay_q <= {first_delay_q[0], first_q};
    end
  end

  assign adc_o = '{x: x_trim, y: y_trim, ovr: |sample_ovr, side: side_out_q};
  assign cap_desc_o = '{
          valid: descriptor_out_q,
          ring_idx: side_out_q.ring_idx,
          align: side_out_q.align
      };

  // Flag overranged bins at their second cycle and report idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ovr_prev_q <= 1'b0;
      ovr_bin_q <= 1'b0;
      tp_error_q <= 1'b0;
      overlap_q <= 1'b0;
      idle_q <= 1'b1;
    end else begin
      ovr_prev_q <= adc_o.ovr;
      ovr_bin_q <= side_out_q.win && !first_delay_q[1] && (adc_o.ovr || ovr_prev_q);
      tp_error_q <= tp_error_x || tp_error_y;
      overlap_q <= overlap || refuse_launch;
      idle_q <= !(launch_i.valid || launch_q.valid || pending_q || open_q || side_q.win
                  || side_out_q.win);
    end
  end

  assign odd_cycle_o = first_q;
  assign cap_events_o = '{ovr_bin: ovr_bin_q, tp_err: tp_error_q, win_overlap: overlap_q};
  assign cap_status_o = '{
          tp_lock_x: tp_lock_x,
          tp_lock_y: tp_lock_y,
          tp_err_x: tp_count_x,
          tp_err_y: tp_count_y
      };
  assign idle_o = idle_q;
  assign unused = ^launch_regs_i.dac_latency;

  // Assertions
  `JD_CAP_ASSERT(one_sop_per_window_a, open_q && side.sop |-> sop_hold_q)
  `JD_CAP_ASSERT(start_on_time_a, pending_q && wait_q == '0 |-> first_q)
  `JD_CAP_ASSERT(sideband_in_window_a, (adc_o.side.sop || adc_o.side.eop) |-> adc_o.side.win)
  `JD_CAP_ASSERT(sop_two_cycles_a, $rose(adc_o.side.sop) |=> adc_o.side.sop ##1 !adc_o.side.sop)
  `JD_CAP_ASSERT(guard_closed_a, chirp && guard_q != '0 |-> !open_q)

endmodule

// verilator lint_on SYNCASYNCNET
`undef JD_CAP_ASSERT

// Configuration check pipeline

module jd_ctrl_check
  import jd_pkg::*;
  import jd_ctrl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  launch_mode_e                     launch_mode_i,
    // Only the checked and compared fields of each set are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                             cfg_i,
    input  logic         [PeriodNsWidth-1:0] round_trip_ns_i,
    input  cfg_t                             last_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output reason_t                          reason_o,
    output logic                             reinit_o,
    output logic                             hp_reset_o
);

  localparam int unsigned WinSumWidth = OffsetWidth + 1;
  localparam int unsigned WinScaledWidth = WinSumWidth + 4;
  localparam int unsigned CompareWidth = PeriodNsWidth + 4;
  localparam int unsigned HalfWidth = LenWidth / 2;
  localparam int unsigned PartialWidth = 2 * HalfWidth;
  localparam int unsigned ProductWidth = LenWidth + HalfWidth + 1;
  localparam int unsigned LimitWidth = LenWidth + 2;
  localparam int unsigned RoomWidth = CompareWidth + 1;
  localparam int unsigned LookAheadWidth = CompBinsWidth + 1;
  localparam int unsigned LookAheadScaledWidth = LookAheadWidth + 6;
  localparam int unsigned RateWidth = 32;
  localparam int unsigned BinsHalfWidth = ChirpBinsWidth / 2;
  localparam int unsigned SweepPartWidth = RateWidth + BinsHalfWidth + 1;
  localparam int unsigned SweepWidth = RateWidth + ChirpBinsWidth + 1;

  // Sweep end limit, 64 times the largest offset from the carrier
  localparam logic signed [SweepWidth-1:0] MaxSweepEnd = SweepWidth'(MaxSweepOffset) <<< 6;

  // Stage 1 registers
  logic period_bad_q1;
  logic range_bad_q1;
  logic length_bad_q1;
  logic [WinSumWidth-1:0] win_sum_q1;
  logic [PeriodNsWidth-1:0] period_ns_q1;
  logic trace_zero_q1;
  logic [PartialWidth-1:0] part_ll_q1;
  logic [PartialWidth-1:0] part_lh_q1;
  logic [PartialWidth-1:0] part_hl_q1;
  logic high_one_q1;
  logic high_many_q1;
  len_t stride_q1;
  logic signed [LenWidth:0] room_q1;
  logic reinit_q1;
  logic hp_reset_q1;
  logic chirp_q1;
  logic [LookAheadScaledWidth-1:0] look_ahead_q1;
  logic signed [SweepPartWidth-1:0] sweep_low_q1;
  logic signed [SweepPartWidth-1:0] sweep_high_q1;
  logic signed [RateWidth-1:0] chirp_f0_q1;

  // Stage 2 registers
  logic period_bad_q2;
  logic range_bad_q2;
  logic length_bad_q2;
  logic [WinScaledWidth-1:0] win_scaled_q2;
  logic trace_bad_q2;
  logic [ProductWidth-1:0] product_q2;
  logic signed [LimitWidth-1:0] limit_q2;
  logic reinit_q2;
  logic hp_reset_q2;
  logic signed [RoomWidth-1:0] room_q2;
  logic chirp_q2;
  logic signed [SweepWidth-1:0] sweep_end_q2;

  // Stage 3 registers
  reason_t reason_q3;
  logic reinit_q3;
  logic hp_reset_q3;

  logic [WinSumWidth-1:0] win_sum;
  logic range_bad;
  logic length_bad;
  logic [HalfWidth-1:0] count_low;
  logic [HalfWidth-1:0] count_high;
  logic [HalfWidth-1:0] stride_low;
  logic [HalfWidth-1:0] stride_high;
  logic chirp;
  logic chirp_range_bad;
  logic chirp_change;
  logic [LookAheadWidth-1:0] look_ahead;

  // Check field ranges
  always_comb begin
    range_bad = 1'b0;
    if (cfg_i.gauge == '0 || cfg_i.gauge > 9'(MaxGauge)) range_bad = 1'b1;
    if (cfg_i.hp_k != '0 && (cfg_i.hp_k < 5'(MinHpK) || cfg_i.hp_k > 5'(MaxHpK))) range_bad = 1'b1;
    if (cfg_i.out_mode > OUT_RAW_DIFF) range_bad = 1'b1;
    if (cfg_i.avg_log2 > 3'(MaxAvgLog2)) range_bad = 1'b1;
    if (cfg_i.gate_bins < 10'(MinGateBins) || cfg_i.gate_bins > 10'(MaxGateBins)) range_bad = 1'b1;
  end

  // Check the chirp fields
  assign chirp = launch_mode_i == LAUNCH_CHIRP;

  always_comb begin
    chirp_range_bad = 1'b0;
    if (cfg_i.chirp_bins < ChirpBinsWidth'(MinChirpBins)) chirp_range_bad = 1'b1;
    if (cfg_i.chirp_bins > ChirpBinsWidth'(MaxChirpBins)) chirp_range_bad = 1'b1;
    if (cfg_i.comp_bins < CompBinsWidth'(MinCompBins)) chirp_range_bad = 1'b1;
    if (cfg_i.comp_bins > CompBinsWidth'(MaxCompBins)) chirp_range_bad = 1'b1;
    if (cfg_i.comp_shift < CompShiftWidth'(MinCompShift)) chirp_range_bad = 1'b1;
    if (cfg_i.chirp_f0 > MaxSweepOffset || cfg_i.chirp_f0 < -MaxSweepOffset) chirp_range_bad = 1'b1;
  end

  assign chirp_change = cfg_i.chirp_f0 != last_cfg_i.chirp_f0
      || cfg_i.chirp_rate != last_cfg_i.chirp_rate
      || cfg_i.chirp_bins != last_cfg_i.chirp_bins
      || cfg_i.comp_bins != last_cfg_i.comp_bins
      || cfg_i.comp_set != last_cfg_i.comp_set;

  // Form COMP_BINS + 512 by wiring. Adding 2^9 to a 10-bit value inverts bit 9 and carries
  // into bit 10 only when bit 9 was set.
  assign look_ahead = {
    cfg_i.comp_bins[CompBinsWidth-1],
    !cfg_i.comp_bins[CompBinsWidth-1],
    cfg_i.comp_bins[CompBinsWidth-2:0]
  };

  // Check the window length
  assign length_bad = cfg_i.win_length[4:0] != '0 || cfg_i.win_length == '0
      || cfg_i.win_length > len_t'(MaxBins);

  // Add one bin of margin by setting bit 0 of the length, which saves an adder. Every length
  // that passes its own check has that bit clear, and any other length fails the window check.
  assign win_sum = WinSumWidth'(cfg_i.win_offset)
      + WinSumWidth'({cfg_i.win_length[LenWidth-1:1], 1'b1, 2'b00});

  // Split the selection count and stride into halves
  assign count_low = cfg_i.trace_count[HalfWidth-1:0];
  assign count_high = cfg_i.trace_count[LenWidth-1:HalfWidth];
  assign stride_low = cfg_i.trace_stride[HalfWidth-1:0];
  assign stride_high = cfg_i.trace_stride[LenWidth-1:HalfWidth];

  // Stage 1: window extent, partial products of TRACE_COUNT times TRACE_STRIDE and of CHIRP_RATE
  // times CHIRP_BINS, look-ahead times 60
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_bad_q1 <= 1'b0;
      range_bad_q1 <= 1'b0;
      length_bad_q1 <= 1'b0;
      win_sum_q1 <= '0;
      period_ns_q1 <= '0;
      trace_zero_q1 <= 1'b0;
      part_ll_q1 <= '0;
      part_lh_q1 <= '0;
      part_hl_q1 <= '0;
      high_one_q1 <= 1'b0;
      high_many_q1 <= 1'b0;
      stride_q1 <= '0;
      room_q1 <= '0;
      reinit_q1 <= 1'b0;
      hp_reset_q1 <= 1'b0;
      chirp_q1 <= 1'b0;
      look_ahead_q1 <= '0;
      sweep_low_q1 <= '0;
      sweep_high_q1 <= '0;
      chirp_f0_q1 <= '0;
    end else begin
      period_bad_q1 <= cfg_i.period_ns < PeriodNsWidth'(MinPeriodNs)
          || cfg_i.period_ns < round_trip_ns_i;
      range_bad_q1 <= range_bad || (chirp && chirp_range_bad);
      length_bad_q1 <= length_bad;
      win_sum_q1 <= win_sum;
      period_ns_q1 <= cfg_i.period_ns;
      trace_zero_q1 <= cfg_i.trace_count == '0 || cfg_i.trace_stride == '0;
      part_ll_q1 <= count_low * stride_low;
      part_lh_q1 <= count_low * stride_high;
      part_hl_q1 <= count_high * stride_low;
      high_one_q1 <= count_high == HalfWidth'(1) && stride_high == HalfWidth'(1);
      high_many_q1 <= count_high != '0 && stride_high != '0
          && !(count_high == HalfWidth'(1) && stride_high == HalfWidth'(1));
      stride_q1 <= cfg_i.trace_stride;
      room_q1 <= $signed({1'b0, cfg_i.win_length}) - $signed({1'b0, cfg_i.trace_start});
      reinit_q1 <= cfg_i.win_offset != last_cfg_i.win_offset
          || cfg_i.win_length != last_cfg_i.win_length
          || cfg_i.state_base != last_cfg_i.state_base
          || cfg_i.nco_inc != last_cfg_i.nco_inc
          || cfg_i.mf_set != last_cfg_i.mf_set
          || (chirp && chirp_change);
      hp_reset_q1 <= cfg_i.gauge != last_cfg_i.gauge
          || cfg_i.hp_k != last_cfg_i.hp_k
          || cfg_i.out_mode != last_cfg_i.out_mode;
      chirp_q1 <= chirp;
      look_ahead_q1 <= chirp ? {look_ahead, 6'b000000} - LookAheadScaledWidth'({look_ahead, 2'b00})
          : '0;
      sweep_low_q1 <= cfg_i.chirp_rate * $signed({1'b0, cfg_i.chirp_bins[BinsHalfWidth-1:0]});
      sweep_high_q1 <= cfg_i.chirp_rate * $signed(
          {1'b0, cfg_i.chirp_bins[ChirpBinsWidth-1:BinsHalfWidth]}
      );
      chirp_f0_q1 <= cfg_i.chirp_f0;
    end
  end

  // Stage 2: scale the window by 15, sum the partial products, and move the selection bound to
  // TRACE_COUNT·TRACE_STRIDE < WIN_LENGTH - TRACE_START + TRACE_STRIDE. A high-by-high product of
  // 2 or more already exceeds any bound, and one of exactly 1 adds 2^18. In chirp mode the
  // look-ahead and hop, 4·(COMP_BINS + 512) samples scaled by 15, come off 16·PERIOD_NS here
  // instead of joining the window sum, which keeps that sum to one adder.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_bad_q2 <= 1'b0;
      range_bad_q2 <= 1'b0;
      length_bad_q2 <= 1'b0;
      win_scaled_q2 <= '0;
      trace_bad_q2 <= 1'b0;
      product_q2 <= '0;
      limit_q2 <= '0;
      reinit_q2 <= 1'b0;
      hp_reset_q2 <= 1'b0;
      room_q2 <= '0;
      chirp_q2 <= 1'b0;
      sweep_end_q2 <= '0;
    end else begin
      period_bad_q2 <= period_bad_q1;
      range_bad_q2 <= range_bad_q1;
      length_bad_q2 <= length_bad_q1;
      win_scaled_q2 <= {win_sum_q1, 4'b0000} - WinScaledWidth'(win_sum_q1);
      trace_bad_q2 <= trace_zero_q1 || high_many_q1;
      product_q2 <= ProductWidth'(part_ll_q1)
          + (ProductWidth'(part_lh_q1) << HalfWidth)
          + (ProductWidth'(part_hl_q1) << HalfWidth)
          + (ProductWidth'(high_one_q1) << (2 * HalfWidth));
      limit_q2 <= LimitWidth'(room_q1) + $signed({2'b00, stride_q1});
      reinit_q2 <= reinit_q1;
      hp_reset_q2 <= hp_reset_q1;
      room_q2 <= $signed({1'b0, period_ns_q1, 4'b0000}) - $signed(RoomWidth'(look_ahead_q1));
      chirp_q2 <= chirp_q1;
      sweep_end_q2 <= (SweepWidth'(chirp_f0_q1) <<< 6) + SweepWidth'(sweep_low_q1)
          + (SweepWidth'(sweep_high_q1) <<< BinsHalfWidth);
    end
  end

  // Stage 3: compare, with the sweep end at 64 times its offset from the carrier
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reason_q3   <= '0;
      reinit_q3   <= 1'b0;
      hp_reset_q3 <= 1'b0;
    end else begin
      reason_q3.period <= period_bad_q2;
      reason_q3.range <= range_bad_q2 || (chirp_q2
          && (sweep_end_q2 > MaxSweepEnd || sweep_end_q2 < -MaxSweepEnd));
      reason_q3.window <= length_bad_q2 || $signed({2'b00, win_scaled_q2}) > room_q2;
      reason_q3.trace <= trace_bad_q2 || limit_q2 < 0
          || product_q2 >= ProductWidth'(unsigned'(limit_q2));
      reinit_q3 <= reinit_q2;
      hp_reset_q3 <= hp_reset_q2;
    end
  end

  assign reason_o   = reason_q3;
  assign reinit_o   = reinit_q3;
  assign hp_reset_o = hp_reset_q3;

endmodule

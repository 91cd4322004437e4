// Pulse scheduler

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_pulse_scheduler (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  jd_pkg::tai_t                                time_i,
    input  jd_pkg::step_t                               step_i,
    input  jd_pkg::step_t                               step_notice_i,
    input  jd_pkg::tb_regs_t                            tb_regs_i,
    input  jd_pkg::launch_regs_t                        launch_regs_i,
    input  jd_pkg::sched_cmd_t                          sched_cmd_i,
    input  jd_pkg::ring_t                               ring_i,
    input  jd_pkg::ring_idx_t                           ring_cur_idx_i,
    input  jd_pkg::servo_status_t                       servo_status_i,
    output logic                  [jd_pkg::SerBins-1:0] launch_ser_o,
    output jd_pkg::launch_t                             launch_o,
    output jd_pkg::launch_t                             gen_launch_o,
    output logic                                        gen_cancel_o,
    output jd_pkg::launch_desc_t                        launch_desc_o,
    output jd_pkg::sched_status_t                       sched_status_o,
    output jd_pkg::sched_events_t                       sched_events_o
);

  import jd_pkg::*;
  import jd_tb_pkg::*;

`ifndef SYNTHESIS
  `define JD_SCHED_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`else
  `define JD_SCHED_ASSERT(name, prop)
`endif

  localparam int unsigned ArmSteps = 9;
  localparam int unsigned ArmLoadMultiple = ArmSteps + 1;
  localparam logic signed [32:0] ArmMinNs = 33'sd4096;
  localparam int unsigned StepWindow = StepNotice - 1;
  localparam int unsigned QuotientBits = 28;
  localparam int unsigned DivisorBits = AddendNsWidth + FracWidth;
  localparam int unsigned IndexWidth = 48;
  localparam logic signed [32:0] Billion = 33'sd1_000_000_000;
  localparam logic signed [32:0] StepLimit = 33'sd1 << 30;

  typedef struct packed {
    logic [PeriodNsWidth-1:0] ns;
    logic [FracWidth-1:0] frac;
  } period_t;

  // Addend, delayed like the time base's own
  addend_t addend1_q;
  addend_t addend2_q;
  addend_t addend3_q;
  span_t tick_q;
  multiples_t multiples;
  mult_t lead;
  span_t lead_ceil;
  mult_t ahead;

  // Period operand of the current ring entry
  ring_entry_t entry;
  period_t period1_q;
  period_t period2_q;
  period_t period3_q;
  logic event_carry_q;
  logic [31:0] event_frac_q;
  span_t launch_op_q;
  span_t skip_op_q;

  // Arming
  logic armed_q;
  logic live_q;
  logic [3:0] arm_count_q;
  logic [SecWidth-1:0] t0_sec_q;
  logic [NsWidth-1:0] t0_ns_q;
  tai_t snap_q;
  logic sec_same_q;
  logic sec_next_q;
  logic [SecWidth-1:0] sec_plus_q;
  logic signed [32:0] ns_diff_q;
  logic signed [32:0] total_q;
  logic arm_ok_q;
  logic lead_carry_q;
  logic [31:0] lead_frac_q;
  logic signed [31:0] lead_ns_q;
  logic run_carry_q;
  logic [31:0] run_frac_q;
  logic signed [31:0] sub_ns_q;
  logic [31:0] start_frac_q;
  logic signed [31:0] start_ns_q;
  logic [3:0] step_age_q;
  logic arm_step_q;
  logic arm_load;
  logic arm_done;
  span_t start_value;
  logic start_near_q;
  logic [PlaceWidth-1:0] start_scaled_q;
  logic place_arm;
  window_t upper_multiples;
  logic place_near;
  span_t count_value;
  logic [PlaceWidth-1:0] place_value;
  place_t placement;

  // Step handling
  logic arm_ready;
  logic notice_take;
  logic notice_held;
  logic held_sec_ok;
  logic signed [32:0] held_ns;
  logic [32:0] held_frac;
  logic signed [32:0] held_check;
  logic notice_sec_ok;
  logic signed [32:0] notice_ns;
  logic [32:0] notice_frac;
  logic notice_reject;
  logic step1_valid_q;
  logic step2_valid_q;
  logic signed [32:0] step1_ns_q;
  logic signed [32:0] step1_check_q;
  logic step1_sec_ok_q;
  logic step1_carry_q;
  logic [31:0] step1_frac_q;
  logic signed [32:0] step2_ns_q;
  logic signed [33:0] step2_left_q;
  logic step2_sec_ok_q;
  logic [31:0] step2_frac_q;
  logic alt_pending_q;
  logic alt_fresh_q;
  span_t alt_q;
  logic alt_taken;
  logic step_reject;
  logic step_drop;
  logic step_disarm;

  // Countdown
  span_t event_op;
  logic hit;
  logic [2:0] hit_bin;
  logic skip;
  logic signed [31:0] count_ns;
  logic count_carry;
  logic [31:0] count_frac;
  logic veto;
  logic launch;
  logic release_launch;
  logic [SerBinWidth-1:0] release_bin;
  logic [IndexWidth-1:0] release_index;
  logic [7:0] release_whole;
  logic [31:0] release_frac;
  logic skip_late;
  logic [15:0] pulse_bins;
  logic overdue;
  logic index_step;
  logic spacing_ok;

  // Launch spacing
  logic first_q;
  logic [31:0] since_q;
  logic [SerBinWidth-1:0] last_bin_q;
  logic [4:0] div_count_q;
  logic [DivisorBits:0] div_rem_q;
  logic [QuotientBits-1:0] div_dividend_q;
  logic [QuotientBits-1:0] div_quotient_q;
  logic div_done_q;
  logic [DivisorBits:0] div_shifted;
  logic signed [31:0] min_spacing_q;
  logic [IndexWidth-1:0] index_q;

  // Launch pipeline
  logic stage1_valid_q;
  logic [SerBinWidth-1:0] stage1_bin_q;
  ring_idx_t stage1_ring_q;
  logic [IndexWidth-1:0] stage1_index_q;
  logic [7:0] stage1_whole_q;
  logic [31:0] stage1_frac_q;
  logic [2:0] stage1_flags_q;
  logic [SerBins-1:0] gate_word;

  // Descriptor pipeline
  logic [2:0] desc_valid_q;
  ring_idx_t [2:0] desc_ring_q;
  logic [2:0][IndexWidth-1:0] desc_index_q;
  logic [2:0][2:0] desc_flags_q;
  tai_t desc_time1_q;
  tai_t desc_time2_q;
  mult_t ser_offset_q;
  mult_t desc_offset_q;
  mult_t desc_rest_q;
  logic desc_carry_q;
  logic [9:0] desc_whole_q;
  logic [ResidualWidth-1:0] desc_residual_q;
  logic [ResidualWidth-1:0] desc_residual2_q;
  logic [NsWidth-1:0] desc_ns_q;
  logic [NsWidth:0] desc_ns_over_q;
  logic [2:0] lead_excess;

  logic unused;

  assign entry = ring_i[ring_cur_idx_i];

  // Delay the addend and form minus one addend per cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addend1_q <= '0;
      addend2_q <= '0;
      addend3_q <= '0;
      tick_q <= '0;
    end else begin
      addend1_q <= tb_regs_i.addend;
      addend2_q <= addend1_q;
      addend3_q <= addend2_q;
      tick_q <= span_neg_addend(addend2_q);
    end
  end

  jd_tb_multiples #(
      .First(PlaceFirst)
  ) u_multiples (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .addend_i(addend3_q),
      .multiples_o(multiples)
  );

  // Lead by the internal and external output latency
  jd_tb_scale u_lead (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .addend_i(addend3_q),
      .factor_i(9'(LaunchOutLatencyBins) + {1'b0, tb_regs_i.ser_latency}),
      .product_o(lead)
  );

  // Scale the addend by the cycles of the arm sequence and the launch lead
  // The arm loads the count that the gate path needs LaunchLeadCycles later, so every decision,
  // period read and step check of the countdown comes that many cycles ahead of the gate path.
  jd_tb_scale u_ahead (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .addend_i(addend3_q),
      .factor_i(9'((ArmLoadMultiple + LaunchLeadCycles) * SerBins)),
      .product_o(ahead)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_ceil <= '0;
    end else begin
      lead_ceil <= span_t'({19'd0, lead + mult_t'(7)} >> 3);
    end
  end

  // Form the period minus one addend for the entry in use
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period1_q <= '0;
      period2_q <= '0;
      period3_q <= '0;
      event_carry_q <= 1'b0;
      event_frac_q <= '0;
      launch_op_q <= '0;
    end else begin
      period1_q <= '{ns: entry.cfg.period_ns, frac: entry.cfg.period_frac};
      period2_q <= period1_q;
      period3_q <= period2_q;
      {event_carry_q, event_frac_q} <= {1'b0, period1_q.frac} + {1'b0, tick_q.frac};
      launch_op_q.frac <= event_frac_q;
      launch_op_q.ns <= $signed({8'd0, period2_q.ns}) + tick_q.ns + $signed({31'd0, event_carry_q});
    end
  end

  // Sample and check the start time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_count_q <= '0;
      t0_sec_q <= '0;
      t0_ns_q <= '0;
      snap_q <= '0;
      sec_same_q <= 1'b0;
      sec_next_q <= 1'b0;
      sec_plus_q <= '0;
      ns_diff_q <= '0;
      total_q <= '0;
      arm_ok_q <= 1'b0;
      lead_carry_q <= 1'b0;
      lead_frac_q <= '0;
      lead_ns_q <= '0;
      run_carry_q <= 1'b0;
      run_frac_q <= '0;
      sub_ns_q <= '0;
      start_frac_q <= '0;
      start_ns_q <= '0;
      start_near_q <= 1'b0;
      start_scaled_q <= '0;
      arm_step_q <= 1'b0;
    end else if (sched_cmd_i.disarm) begin
      arm_count_q <= '0;
    end else if (arm_count_q == '0) begin
      if (sched_cmd_i.arm) begin
        arm_count_q <= 4'd1;
        t0_sec_q <= sched_cmd_i.t0_sec;
        t0_ns_q <= sched_cmd_i.t0_ns;
        snap_q <= time_i;
        arm_step_q <= step_i.valid || (step_age_q < 4'(StepWindow));
      end
    end else begin
      arm_count_q <= (arm_count_q == 4'(ArmSteps)) ? '0 : arm_count_q + 4'd1;
      if (step_i.valid) begin
        arm_step_q <= 1'b1;
      end
      case (arm_count_q)
        1: begin
          sec_same_q <= (t0_sec_q == snap_q.sec);
          sec_plus_q <= snap_q.sec + 1'b1;
          ns_diff_q  <= $signed({3'd0, t0_ns_q}) - $signed({3'd0, snap_q.ns});
        end
        2: sec_next_q <= (t0_sec_q == sec_plus_q);
        3: total_q <= ns_diff_q + (sec_next_q ? Billion : 33'sd0);
        4: begin
          arm_ok_q <= (sec_same_q || sec_next_q)
                      && (total_q > ArmMinNs || (total_q == ArmMinNs && snap_q.frac == '0))
                      && (total_q < Billion || (total_q == Billion && snap_q.frac != '0));
          {lead_carry_q, lead_frac_q} <= {1'b0, snap_q.frac} + {1'b0, lead_ceil.frac};
        end
        5: begin
          {run_carry_q, run_frac_q} <= {1'b0, lead_frac_q} + {1'b0, ahead[34:3]};
          lead_ns_q <= lead_ceil.ns + $signed({31'd0, lead_carry_q});
        end
        6:
        sub_ns_q <= lead_ns_q + $signed(32'(ahead[MultWidth-1:35])) + $signed({31'd0, run_carry_q});
        7: begin
          // Take the borrow of the negated fraction as a missing carry-in
          start_frac_q <= -run_frac_q;
          start_ns_q <= $signed(
              total_q[31:0]
          ) + $signed(
              ~sub_ns_q
          ) + $signed(
              {31'd0, run_frac_q == '0}
          );
        end
        8: begin
          start_near_q   <= start_value.ns[31:PlaceNsBits] == '0;
          start_scaled_q <= place_scaled(start_value, 1'b0) + PlaceWidth'(multiples[PlaceFirst]);
        end
        default: ;
      endcase
    end
  end

  assign start_value.ns = start_ns_q;
  assign start_value.frac = start_frac_q;
  assign arm_load = (arm_count_q == 4'(ArmSteps)) && !sched_cmd_i.disarm;
  assign arm_done = arm_load && arm_ok_q && !arm_step_q && !step_i.valid && !armed_q;
  assign arm_ready = (arm_count_q == 4'(ArmSteps)) && arm_ok_q && !arm_step_q && !armed_q;

  // Age of the last step notice
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_age_q <= 4'hF;
    end else if (step_i.valid) begin
      step_age_q <= '0;
    end else if (step_age_q != 4'hF) begin
      step_age_q <= step_age_q + 4'd1;
    end
  end

  // Take the step notices a launch lead ahead of the applied steps
  jd_sched_notice u_notice (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .step_notice_i(step_notice_i),
      .addend_i(addend3_q),
      .live_i(live_q),
      .load_ready_i(arm_ready),
      .load_i(arm_done),
      .disarm_i(sched_cmd_i.disarm),
      .reject_i(step_drop),
      .take_o(notice_take),
      .held_o(notice_held),
      .held_sec_ok_o(held_sec_ok),
      .held_ns_o(held_ns),
      .held_frac_o(held_frac),
      .held_check_o(held_check),
      .reject_o(notice_reject)
  );

  // Form the fresh notice's operands, and take the held notice's in the load cycle
  assign notice_sec_ok = (step_notice_i.sec == '0) || (step_notice_i.sec == 48'sd1)
                         || (step_notice_i.sec == -48'sd1);
  assign notice_ns = 33'(step_notice_i.ns) + ((step_notice_i.sec == 48'sd1) ? Billion
                                            : (step_notice_i.sec == -48'sd1) ? -Billion : 33'sd0);
  assign notice_frac = {1'b0, step_notice_i.frac} + {1'b0, addend3_q.frac};

  // Turn a step into minus the step and one addend, over three cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step1_valid_q <= 1'b0;
      step2_valid_q <= 1'b0;
      step1_ns_q <= '0;
      step1_check_q <= '0;
      step1_sec_ok_q <= 1'b0;
      step1_carry_q <= 1'b0;
      step1_frac_q <= '0;
      step2_ns_q <= '0;
      step2_left_q <= '0;
      step2_sec_ok_q <= 1'b0;
      step2_frac_q <= '0;
    end else begin
      step1_valid_q <= notice_take;
      step1_sec_ok_q <= notice_held ? held_sec_ok : notice_sec_ok;
      step1_ns_q <= notice_held ? held_ns : notice_ns;
      step1_check_q <= notice_held ? held_check : notice_ns;
      {step1_carry_q, step1_frac_q} <= notice_held ? held_frac : notice_frac;
      step2_valid_q <= step1_valid_q && live_q && !sched_cmd_i.disarm;
      step2_sec_ok_q <= step1_sec_ok_q;
      step2_ns_q <= step1_ns_q + $signed({29'd0, addend3_q.ns}) + $signed({32'd0, step1_carry_q});
      step2_left_q <= 34'(count_ns) - 34'(step1_check_q);
      step2_frac_q <= step1_frac_q;
    end
  end

  // Refuse a step that would take the countdown out of its range
  // The count is sampled two or three cycles before the step is applied, so the applied value stays
  // within a few periods of the checked one, far inside the signed 32-bit count.
  assign step_reject = !step2_sec_ok_q || step2_ns_q >= StepLimit || step2_ns_q <= -StepLimit
                       || step2_left_q >= 34'(StepLimit) || step2_left_q <= -34'(StepLimit);
  assign step_drop = step2_valid_q && step_reject && !sched_cmd_i.disarm;
  assign step_disarm = notice_reject && !sched_cmd_i.disarm;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alt_pending_q <= 1'b0;
      alt_fresh_q <= 1'b0;
      alt_q <= '0;
    end else begin
      if (!live_q || sched_cmd_i.disarm || step_drop) begin
        alt_pending_q <= 1'b0;
      end else if (step2_valid_q && !step_reject) begin
        alt_pending_q <= 1'b1;
        alt_fresh_q <= 1'b1;
        alt_q.ns <= $signed(~step2_ns_q[31:0]) + $signed({31'd0, step2_frac_q == '0});
        alt_q.frac <= -step2_frac_q;
      end else if (alt_taken) begin
        alt_pending_q <= 1'b0;
      end
      if (!(step2_valid_q && !step_reject)) begin
        alt_fresh_q <= 1'b0;
      end
    end
  end

  // Check the spacing to the previous launch in serializer bins
  assign spacing_ok = $signed(
      {1'b0, since_q}
  ) > 33'(min_spacing_q >>> 3) || ($signed(
      {1'b0, since_q}
  ) == 33'(min_spacing_q >>> 3) && placement.bin >= min_spacing_q[2:0]);
  assign veto = !live_q || sched_cmd_i.disarm || (!first_q && (!div_done_q || !spacing_ok));

  assign event_op = hit ? launch_op_q : skip_op_q;

  // Place the count one cycle ahead, or the start value in the load cycle of an arm
  // A disarmed countdown is vetoed and reloaded by the arm, so it does not need its own placement
  // in that cycle. The start value lands in the first cycle, so it is placed one addend ahead.
  assign upper_multiples = multiples[2*PlaceFirst:PlaceFirst];
  assign place_arm = (arm_count_q == 4'(ArmSteps)) && !armed_q;
  assign place_near = place_arm ? start_near_q : count_ns[31:PlaceNsBits] == '0;
  assign count_value.ns = count_ns;
  assign count_value.frac = count_frac;
  assign place_value = place_arm ? start_scaled_q : place_scaled(count_value, count_carry);
  assign placement = place(place_near, place_value, upper_multiples);

  jd_tb_countdown u_countdown (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tick_i(tick_q),
      .event_i(event_op),
      .alt_valid_i(alt_pending_q),
      .alt_fresh_i(alt_fresh_q),
      .alt_i(alt_q),
      .veto_i(veto),
      .next_place_i(placement),
      .load_i(arm_done),
      .load_value_i(start_value),
      .load_place_i(placement),
      .alt_taken_o(alt_taken),
      .hit_o(hit),
      .bin_o(hit_bin),
      .skip_o(skip),
      .value_ns_o(count_ns),
      .value_carry_o(count_carry),
      .value_frac_o(count_frac)
  );

  assign launch = hit && live_q && !sched_cmd_i.disarm;

  // Count a grid point from registers only
  // The index ignores the disarm and arm inputs, because a select from a port ahead of the 48-bit
  // increment fails slow-corner timing. Its value is used only at a launch, and it is held at 0
  // while disarmed, so the result is the same.
  assign overdue = count_ns[31] && !(count_carry && (&count_ns));
  assign index_step = live_q && (hit || (overdue && !alt_pending_q));

  // Track the armed state, the grid index and the spacing
  // The countdown stops at a refused step, and the ports follow in the cycle in which the gate path
  // would have refused it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= 1'b0;
      live_q <= 1'b0;
      first_q <= 1'b0;
      index_q <= '0;
      since_q <= '0;
      last_bin_q <= '0;
      skip_op_q <= '0;
    end else begin
      if (sched_cmd_i.disarm || step_disarm) begin
        armed_q <= 1'b0;
      end else if (arm_done) begin
        armed_q <= 1'b1;
      end
      if (sched_cmd_i.disarm || step_drop) begin
        live_q <= 1'b0;
      end else if (arm_done) begin
        live_q <= 1'b1;
      end
      if (arm_done) begin
        first_q   <= 1'b1;
        skip_op_q <= launch_op_q;
      end else if (launch) begin
        first_q <= 1'b0;
        skip_op_q <= launch_op_q;
        last_bin_q <= hit_bin;
      end
      if (!live_q) begin
        index_q <= '0;
      end else if (index_step) begin
        index_q <= index_q + 1'b1;
      end
      if (launch) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  // Divide eight periods by the addend for the minimum spacing
  assign div_shifted = {div_rem_q[DivisorBits-1:0], div_dividend_q[QuotientBits-1]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_count_q <= '0;
      div_rem_q <= '0;
      div_dividend_q <= '0;
      div_quotient_q <= '0;
      div_done_q <= 1'b0;
      min_spacing_q <= '0;
    end else if (launch) begin
      div_count_q <= 5'd1;
      div_rem_q <= (DivisorBits + 1)'({period3_q, 3'b000} >> QuotientBits);
      div_dividend_q <= {period3_q.frac[QuotientBits-4:0], 3'b000};
      div_quotient_q <= '0;
      div_done_q <= 1'b0;
    end else if (div_count_q != '0 && div_count_q <= 5'(QuotientBits)) begin
      div_count_q <= div_count_q + 5'd1;
      div_dividend_q <= div_dividend_q << 1;
      if (div_shifted >= (DivisorBits + 1)'(addend3_q)) begin
        div_rem_q <= div_shifted - (DivisorBits + 1)'(addend3_q);
        div_quotient_q <= {div_quotient_q[QuotientBits-2:0], 1'b1};
      end else begin
        div_rem_q <= div_shifted;
        div_quotient_q <= {div_quotient_q[QuotientBits-2:0], 1'b0};
      end
    end else if (div_count_q != '0) begin
      div_count_q <= '0;
      div_done_q <= 1'b1;
      min_spacing_q <= $signed({4'd0, div_quotient_q}) + $signed({29'd0, last_bin_q}) - 32'sd16;
    end
  end

  // Hold each launch for the lead, then hand it to the gate path
  jd_sched_lead u_lead_hold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .decide_i(launch),
      .bin_i(hit_bin),
      .ring_idx_i(ring_cur_idx_i),
      .index_i(index_q),
      .whole_i(count_ns[7:0] + 8'(count_carry)),
      .frac_i(count_frac),
      .skip_i(skip && live_q),
      .disarm_i(sched_cmd_i.disarm),
      .gen_launch_o(gen_launch_o),
      .gen_cancel_o(gen_cancel_o),
      .release_o(release_launch),
      .release_bin_o(release_bin),
      .release_index_o(release_index),
      .release_whole_o(release_whole),
      .release_frac_o(release_frac),
      .skip_o(skip_late)
  );

  // Build the gate word, as long as the chirp in chirp mode
  assign pulse_bins = (launch_regs_i.launch_mode == LAUNCH_CHIRP)
                      ? {2'b00, entry.cfg.chirp_bins, 4'b0000} : 16'(entry.cfg.gate_bins);

  jd_tb_pulse_word u_gate_word (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(release_launch),
      .bin_i  (release_bin),
      .width_i(pulse_bins),
      .word_o (gate_word)
  );

  // Hold the launch for one stage beside the gate word
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage1_bin_q   <= '0;
      stage1_ring_q  <= '0;
      stage1_index_q <= '0;
      stage1_whole_q <= '0;
      stage1_frac_q  <= '0;
      stage1_flags_q <= '0;
    end else begin
      stage1_valid_q <= release_launch;
      if (release_launch) begin
        stage1_bin_q <= release_bin;
        stage1_ring_q <= ring_cur_idx_i;
        stage1_index_q <= release_index;
        stage1_whole_q <= release_whole;
        stage1_frac_q <= release_frac;
        stage1_flags_q <= {servo_status_i.locked, servo_status_i.holdover, servo_status_i.ref_lost};
      end
    end
  end

  // Drive the port and the events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_ser_o <= '0;
      launch_o <= '0;
      sched_events_o <= '0;
      sched_status_o <= '0;
    end else begin
      launch_ser_o <= gate_word;
      launch_o.valid <= stage1_valid_q;
      launch_o.ser_bin <= stage1_bin_q;
      launch_o.ring_idx <= stage1_ring_q;
      sched_events_o.launched <= stage1_valid_q;
      sched_events_o.launch_skipped <= skip_late && armed_q;
      sched_events_o.step_disarm <= step_disarm;
      sched_events_o.arm_refused <= arm_load && !arm_done;
      sched_status_o.armed <= (armed_q || arm_done) && !sched_cmd_i.disarm && !step_disarm;
      if (stage1_valid_q) begin
        sched_status_o.pulse_index <= stage1_index_q;
      end
    end
  end

  // Compute the launch time at the pin and the residual below it
  // Only multiples 8 and up are kept, so multiple j is taken as multiple 8+j less one addend.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_q <= '0;
      desc_ring_q <= '0;
      desc_index_q <= '0;
      desc_flags_q <= '0;
      desc_time1_q <= '0;
      desc_time2_q <= '0;
      ser_offset_q <= '0;
      desc_offset_q <= '0;
      desc_rest_q <= '0;
      desc_carry_q <= 1'b0;
      desc_whole_q <= '0;
      desc_residual_q <= '0;
      desc_residual2_q <= '0;
      desc_ns_q <= '0;
      desc_ns_over_q <= '0;
    end else begin
      desc_valid_q <= {desc_valid_q[1:0], stage1_valid_q};
      desc_ring_q[2:1] <= desc_ring_q[1:0];
      desc_ring_q[0] <= stage1_ring_q;
      desc_index_q[2:1] <= desc_index_q[1:0];
      desc_index_q[0] <= stage1_index_q;
      desc_flags_q[2:1] <= desc_flags_q[1:0];
      desc_flags_q[0] <= stage1_flags_q;
      desc_time1_q <= time_i;
      desc_time2_q <= desc_time1_q;
      desc_residual2_q <= desc_residual_q;

      ser_offset_q <= lead - multiples[LaunchOutLatencyBins];
      desc_offset_q <= ser_offset_q + upper_multiples[stage1_bin_q] - multiples[PlaceFirst];
      desc_rest_q <= mult_t'({stage1_whole_q, stage1_frac_q, lead_excess}) + multiples[PlaceFirst]
                     - upper_multiples[stage1_bin_q];

      desc_carry_q <= ({1'b0, time_i.frac} + {1'b0, desc_offset_q[34:3]}) >= 33'h1_0000_0000;
      desc_whole_q <= desc_offset_q[MultWidth-1:35];
      desc_residual_q <= (desc_rest_q[MultWidth-1:35] != '0) ? '1 : desc_rest_q[34:19];

      desc_ns_q <= desc_time1_q.ns + NsWidth'(desc_whole_q) + NsWidth'(desc_carry_q);

      // Fold the second here, so that the output stage only selects. The sign of the folded sum
      // decides, because the sum stays below 2^30.
      desc_ns_over_q <= {1'b0, desc_time1_q.ns} + (NsWidth + 1)'(desc_whole_q)
                        + (NsWidth + 1)'(desc_carry_q) - (NsWidth + 1)'(NsPerSecond);
    end
  end

  // Give back what rounding the lead up took from the count, in eighths of 2^-32 ns
  assign lead_excess = ~lead[2:0] + 3'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_desc_o <= '0;
    end else begin
      launch_desc_o.valid <= desc_valid_q[2];
      launch_desc_o.ring_idx <= desc_ring_q[2];
      launch_desc_o.pulse_index <= desc_index_q[2];
      {launch_desc_o.locked, launch_desc_o.holdover, launch_desc_o.ref_lost} <= desc_flags_q[2];
      launch_desc_o.residual <= desc_residual2_q;
      if (!desc_ns_over_q[NsWidth]) begin
        launch_desc_o.ns  <= desc_ns_over_q[NsWidth-1:0];
        launch_desc_o.sec <= desc_time2_q.sec + 1'b1;
      end else begin
        launch_desc_o.ns  <= desc_ns_q;
        launch_desc_o.sec <= desc_time2_q.sec;
      end
    end
  end

  assign unused = ^{
    tb_regs_i.des_latency, tb_regs_i.ref_interval, tb_regs_i.pps_width, servo_status_i, entry,
    div_rem_q[DivisorBits], desc_rest_q[18:0], desc_offset_q[2:0], desc_time2_q.frac,
    desc_time2_q.ns, desc_time1_q.frac, count_ns[31:8], step_i, multiples[PlaceFirst-1:0],
    ahead[2:0], launch_regs_i.dac_latency
  };

  // Invariants
  `JD_SCHED_ASSERT(a_launch_spacing, !(launch_o.valid && $past(launch_o.valid)))
  `JD_SCHED_ASSERT(a_launch_armed, launch |-> live_q && armed_q)
  `JD_SCHED_ASSERT(a_live_armed, live_q |-> armed_q)
  `JD_SCHED_ASSERT(a_release_armed, release_launch |-> armed_q)
  `JD_SCHED_ASSERT(a_launch_in_range,
                   launch |-> (count_ns[31:4] == '0 || (&count_ns && count_carry)))
  `JD_SCHED_ASSERT(a_skip_not_launch, !(skip && hit))
  `JD_SCHED_ASSERT(a_index_step, live_q |-> index_step == (hit || skip))
  `JD_SCHED_ASSERT(a_after_launch, $past(launch) |-> !count_ns[31])
  `JD_SCHED_ASSERT(a_alt_armed, alt_pending_q |-> live_q)
  `JD_SCHED_ASSERT(a_step_applied_first, step2_valid_q |-> !alt_pending_q && !step1_valid_q)
  `JD_SCHED_ASSERT(a_alt_prompt, alt_pending_q && !alt_fresh_q && !hit |-> alt_taken)
  `JD_SCHED_ASSERT(a_arm_once, arm_done |-> !armed_q)
  `JD_SCHED_ASSERT(a_arm_placed, arm_done |-> place_arm)
  `JD_SCHED_ASSERT(a_place_vetoed, place_arm |-> veto && !alt_pending_q)
  `JD_SCHED_ASSERT(a_start_held, arm_count_q == 4'(ArmSteps - 1) |=> $stable(start_value))

  `undef JD_SCHED_ASSERT

endmodule

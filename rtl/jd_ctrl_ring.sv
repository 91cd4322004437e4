// Configuration ring and APPLY sequencing

// The reset also disables the assertions
// verilator lint_off SYNCASYNCNET
module jd_ctrl_ring
  import jd_pkg::*;
  import jd_ctrl_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  cfg_t                             shadow_i,
    input  logic         [PeriodNsWidth-1:0] round_trip_ns_i,
    input  logic                             shadow_write_i,
    input  launch_mode_e                     launch_mode_i,
    input  logic                             mode_write_i,
    input  logic                             apply_i,
    input  logic                             arm_i,
    input  logic                             arm_reject_i,
    input  logic                             cancel_i,
    input  logic                             launch_valid_i,
    input  ring_idx_t                        launch_idx_i,
    input  logic                             sched_arm_refused_i,
    output ring_t                            ring_o,
    output ring_idx_t                        ring_cur_idx_o,
    output logic                             sched_arm_o,
    output logic                             apply_pending_o,
    output logic                             arm_busy_o,
    output logic                             active_mf_set_o,
    output logic                             active_comp_set_o,
    output logic         [             15:0] apply_status_o,
    output logic                             applied_o,
    output logic                             rejected_o,
    output logic                             arm_refused_o
);

`ifndef SYNTHESIS
  `define JD_CTRL_RING_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s failed", `"name`");
`else
  `define JD_CTRL_RING_ASSERT(name, prop)
`endif

  localparam int unsigned SettleWidth = $clog2(CheckLatency + 1);

  reason_t reason;
  logic reinit_change;
  logic hp_change;
  logic settled;

  logic [SettleWidth-1:0] settle_q;
  logic launch_q;
  logic launch_apply_q;
  logic apply_pending_q;
  logic arm_pending_q;
  logic sched_arm_q;
  ring_t ring_q;
  ring_idx_t cur_q;
  logic [SeqWidth-1:0] cur_seq_q;
  logic [SeqWidth-1:0] next_seq_q;
  cfg_t last_cfg_q;

  logic apply_ok_q;
  logic apply_rej_q;
  reason_t apply_reason_q;
  logic arm_ok_q;
  logic arm_ref_q;
  reason_t arm_reason_q;

  logic launch_write;
  logic launch_accept;
  logic arm_decide;
  logic arm_accept;
  logic ring_write;
  ring_idx_t write_idx;
  ring_entry_t write_entry;

  // Check the shadow set continuously
  jd_ctrl_check u_check (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .launch_mode_i(launch_mode_i),
      .cfg_i(shadow_i),
      .round_trip_ns_i(round_trip_ns_i),
      .last_cfg_i(last_cfg_q),
      .reason_o(reason),
      .reinit_o(reinit_change),
      .hp_reset_o(hp_change)
  );

  // Track how long the checked inputs have been stable
  assign settled = settle_q == SettleWidth'(CheckLatency);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (shadow_write_i || mode_write_i || ring_write) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  // Decide one cycle after the launch, on the APPLY state seen in the launch cycle
  assign launch_write = launch_q;
  assign launch_accept = launch_apply_q && reason == '0;

  // Decide an arm once the check has settled and no launch is being handled
  assign arm_decide = arm_pending_q && settled && !launch_q;
  assign arm_accept = arm_decide && reason == '0;

  assign ring_write = launch_write || arm_accept;

  // Select the entry to write
  always_comb begin
    write_idx = cur_q;
    write_entry.valid = 1'b1;
    write_entry.seq = cur_seq_q;
    write_entry.cfg = shadow_i;
    write_entry.reinit = 1'b1;
    write_entry.hp_reset = 1'b1;
    if (launch_write) begin
      write_idx = cur_q + 1'b1;
      write_entry.seq = next_seq_q;
      if (launch_accept) begin
        write_entry.reinit   = reinit_change;
        write_entry.hp_reset = hp_change;
      end else begin
        write_entry.cfg = last_cfg_q;
        write_entry.reinit = 1'b0;
        write_entry.hp_reset = 1'b0;
      end
    end
  end

  // Launch and arm sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
      launch_apply_q <= 1'b0;
      arm_pending_q <= 1'b0;
      sched_arm_q <= 1'b0;
    end else begin
      launch_q <= launch_valid_i;
      launch_apply_q <= launch_valid_i && apply_pending_q;
      sched_arm_q <= arm_accept && !cancel_i;
      if (cancel_i || arm_decide) begin
        arm_pending_q <= 1'b0;
      end else if (arm_i) begin
        arm_pending_q <= 1'b1;
      end
    end
  end

  // Hold a pending APPLY until a launch or an arm decision settles it. An arm that fails the
  // checks rejects the pending set, because the shadow writes that would mend it are refused
  // while it is pending.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_pending_q <= 1'b0;
    end else if (apply_i) begin
      apply_pending_q <= 1'b1;
    end else if (launch_apply_q || arm_decide) begin
      apply_pending_q <= 1'b0;
    end
  end

  // Write the ring. The sequence number counts launches, so an ARM rewrites the current entry
  // with the number that the last launch gave it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_q <= '0;
      cur_q <= '0;
      cur_seq_q <= '0;
      next_seq_q <= SeqWidth'(1);
      last_cfg_q <= '0;
    end else if (ring_write) begin
      ring_q[write_idx] <= write_entry;
      cur_q <= write_idx;
      last_cfg_q <= write_entry.cfg;
      if (launch_write) begin
        cur_seq_q  <= next_seq_q;
        next_seq_q <= next_seq_q + 1'b1;
      end
    end
  end

  // Record the outcome of the last APPLY and the last ARM
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_ok_q <= 1'b0;
      apply_rej_q <= 1'b0;
      apply_reason_q <= '0;
      arm_ok_q <= 1'b0;
      arm_ref_q <= 1'b0;
      arm_reason_q <= '0;
    end else begin
      if ((launch_apply_q && launch_accept) || (arm_accept && apply_pending_q)) begin
        apply_ok_q <= 1'b1;
        apply_rej_q <= 1'b0;
        apply_reason_q <= '0;
      end else if (launch_apply_q || (arm_decide && apply_pending_q)) begin
        apply_ok_q <= 1'b0;
        apply_rej_q <= 1'b1;
        apply_reason_q <= reason;
      end
      if (arm_decide) begin
        arm_ok_q <= arm_accept;
        arm_ref_q <= !arm_accept;
        arm_reason_q <= reason;
      end else if (arm_reject_i || sched_arm_refused_i) begin
        arm_ok_q <= 1'b0;
        arm_ref_q <= 1'b1;
        arm_reason_q <= '0;
      end
    end
  end

  // Outputs
  assign ring_o = ring_q;
  assign ring_cur_idx_o = cur_q;
  assign sched_arm_o = sched_arm_q;
  assign apply_pending_o = apply_pending_q;
  assign arm_busy_o = arm_pending_q || sched_arm_q;
  assign active_mf_set_o = last_cfg_q.mf_set;
  assign active_comp_set_o = last_cfg_q.comp_set;
  assign apply_status_o = {
    arm_reason_q, 2'b00, arm_ref_q, arm_ok_q, apply_reason_q, 2'b00, apply_rej_q, apply_ok_q
  };
  assign applied_o = (launch_apply_q && launch_accept) || (arm_accept && apply_pending_q);
  assign rejected_o = (launch_apply_q && !launch_accept) ||
      (arm_decide && !arm_accept && apply_pending_q);
  assign arm_refused_o = arm_decide && !arm_accept;

  // Check the sequencing
  `JD_CTRL_RING_ASSERT(a_launch_on_current, launch_valid_i |-> launch_idx_i == cur_q)
  `JD_CTRL_RING_ASSERT(a_launch_entry_valid, launch_valid_i |-> ring_q[cur_q].valid)
  `JD_CTRL_RING_ASSERT(a_apply_settled, launch_apply_q |-> settled)
  `JD_CTRL_RING_ASSERT(a_no_shadow_write_pending, apply_pending_q |-> !shadow_write_i)
  `JD_CTRL_RING_ASSERT(a_no_launch_while_arming, arm_pending_q |-> !launch_valid_i)
  `JD_CTRL_RING_ASSERT(a_arm_settles_apply, arm_decide && !apply_i |=> !apply_pending_q)
  `JD_CTRL_RING_ASSERT(a_launches_apart, launch_valid_i |=> !launch_valid_i)
  `JD_CTRL_RING_ASSERT(a_entry_checked, ring_write |-> launch_write || reason == '0)
  `JD_CTRL_RING_ASSERT(a_current_seq, ring_q[cur_q].seq == cur_seq_q)
  `JD_CTRL_RING_ASSERT(a_seq_next, next_seq_q == cur_seq_q + 1'b1)

  `undef JD_CTRL_RING_ASSERT

endmodule

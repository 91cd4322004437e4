// Coverage monitors on unit ports

// Register accesses, APPLY and ARM results, interrupt sources and period changes
module jd_cov_control_mon (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic [jd_pkg::ApbAddrWidth-1:0]       paddr_i,
    input logic                                  psel_i,
    input logic                                  penable_i,
    input logic                                  pwrite_i,
    input logic [jd_pkg::ApbDataWidth-1:0]       pwdata_i,
    input logic                                  pready_o,
    input logic [jd_pkg::ApbDataWidth-1:0]       prdata_o,
    input logic                                  packer_idle_i,
    input jd_pkg::packer_events_t                packer_events_i
);
  localparam logic [11:0] RegCmd = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h014;
  localparam logic [11:0] RegApplyStatus = 12'h01C;
  localparam logic [11:0] RegPeriodNs = 12'h040;
  localparam logic [11:0] RegPeriodFrac = 12'h044;
  localparam int IrqSources = 28;

  covergroup cg_apply_reject with function sample(logic [3:0] apply_reason, logic [3:0] arm_reason, bit arm);
    cp_apply_period: coverpoint apply_reason[0] iff (!arm) {bins rejected = {1};}
    cp_apply_window: coverpoint apply_reason[1] iff (!arm) {bins rejected = {1};}
    cp_apply_selection: coverpoint apply_reason[2] iff (!arm) {bins rejected = {1};}
    cp_apply_range: coverpoint apply_reason[3] iff (!arm) {bins rejected = {1};}
    cp_arm_period: coverpoint arm_reason[0] iff (arm) {bins refused = {1};}
    cp_arm_window: coverpoint arm_reason[1] iff (arm) {bins refused = {1};}
    cp_arm_selection: coverpoint arm_reason[2] iff (arm) {bins refused = {1};}
    cp_arm_range: coverpoint arm_reason[3] iff (arm) {bins refused = {1};}
    cp_arm_no_check: coverpoint arm_reason iff (arm) {bins state_or_range = {0};}
  endgroup

  covergroup cg_irq_source with function sample(int source);
    cp_source: coverpoint source {
      bins applied = {0};
      bins rejected = {1};
      bins arm_refused = {2};
      bins step_disarm = {3};
      bins late = {4};
      bins skipped = {5};
      bins stale = {6};
      bins dropped = {7};
      bins rerr = {8};
      bins berr = {9};
      bins host_lost = {10};
      bins trace_skipped = {11};
      bins launch_skipped = {12};
      bins fade = {13};
      bins overrange = {14};
      bins ref_loss = {15};
      bins glitch = {16};
      bins doubled = {17};
      bins missing = {18};
      bins outside = {19};
      bins lock_gained = {20};
      bins lock_lost = {21};
      bins tp_err = {22};
      bins idle = {23};
      bins ts_new = {24};
      bins ref_return = {25};
      bins win_overlap = {26};
      bins comp_sat = {27};
    }
  endgroup

  covergroup cg_period_change with function sample(bit period_write, bit apply, bit mid_trace);
    cp_period_write: coverpoint mid_trace iff (period_write) {
      bins between_traces = {0};
      bins mid_trace = {1};
    }
    cp_apply_after_period: coverpoint mid_trace iff (apply) {bins mid_trace = {1};}
  endgroup

  covergroup cg_trace_skipped with function sample(bit skipped);
    cp_skipped: coverpoint skipped {bins trace_skipped = {1};}
  endgroup

  cg_apply_reject apply_reject_cov = new();
  cg_irq_source irq_source_cov = new();
  cg_period_change period_change_cov = new();
  cg_trace_skipped trace_skipped_cov = new();
  logic period_written;

  // Sample every completed register access
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_written <= 1'b0;
    end else if (psel_i && penable_i && pready_o) begin
      if (!pwrite_i && paddr_i == RegApplyStatus) begin
        if (prdata_o[1]) apply_reject_cov.sample(prdata_o[7:4], prdata_o[15:12], 1'b0);
        if (prdata_o[9]) apply_reject_cov.sample(prdata_o[7:4], prdata_o[15:12], 1'b1);
      end
      if (!pwrite_i && paddr_i == RegIrqStatus) begin
        for (int source = 0; source < IrqSources; source++) begin
          if (prdata_o[source]) irq_source_cov.sample(source);
        end
      end
      if (pwrite_i && (paddr_i == RegPeriodNs || paddr_i == RegPeriodFrac)) begin
        period_written <= 1'b1;
        period_change_cov.sample(1'b1, 1'b0, !packer_idle_i);
      end
      if (pwrite_i && paddr_i == RegCmd && pwdata_i[0]) begin
        if (period_written) period_change_cov.sample(1'b0, 1'b1, !packer_idle_i);
        period_written <= 1'b0;
      end
    end
  end

  // Sample traces that could not start because the host held the stream
  always @(posedge clk_i) begin
    if (rst_ni && packer_events_i.trace_skipped) trace_skipped_cov.sample(1'b1);
  end
endmodule

// Phase steps next to plus and minus pi, and faded bins
module jd_cov_demod_mon (
    input logic               clk_i,
    input logic               rst_ni,
    input jd_pkg::demod_bin_t dm_o
);
  covergroup cg_phase_step with function sample(int step, bit faded);
    cp_step: coverpoint step iff (!faded) {
      bins near_plus_pi = {[32767 - 255 : 32767]};
      bins minus_pi = {-32768};
      bins near_minus_pi = {[-32767 : -32767 + 255]};
      bins small_step = {[-256 : 256]};
    }
    cp_faded: coverpoint faded {bins faded = {1};}
  endgroup

  cg_phase_step phase_step_cov = new();

  always @(posedge clk_i) begin
    if (rst_ni && dm_o.hdr.valid) phase_step_cov.sample(int'(dm_o.step), dm_o.faded);
  end
endmodule

// Read latency classes, late records and reset with bursts outstanding
module jd_cov_stream_mon (
    input logic                   clk_i,
    input logic                   rst_ni,
    input jd_pkg::axi_req_t       axi_req_o,
    input jd_pkg::axi_rsp_t       axi_rsp_i,
    input jd_pkg::stream_events_t stream_events_o
);
  // 200 ns and 1.5 us in cycles of 1.875 ns
  localparam int LatencyMin = 107;
  localparam int LatencyMax = 800;

  covergroup cg_read_latency with function sample(int latency);
    cp_latency: coverpoint latency {
      bins below_range = {[0 : LatencyMin - 1]};
      bins lower_half = {[LatencyMin : (LatencyMin + LatencyMax) / 2]};
      bins upper_half = {[(LatencyMin + LatencyMax) / 2 + 1 : LatencyMax]};
      bins beyond_range = {[LatencyMax + 1 : $]};
    }
  endgroup

  covergroup cg_stream_event with function sample(jd_pkg::stream_events_t events);
    cp_late: coverpoint events.late {bins late = {1};}
    cp_skipped: coverpoint events.skipped {bins skipped = {1};}
    cp_stale: coverpoint events.stale {bins stale = {1};}
    cp_dropped: coverpoint events.dropped {bins dropped = {1};}
  endgroup

  covergroup cg_stream_reset with function sample(int reads, int writes);
    cp_reads: coverpoint reads {
      bins none = {0};
      bins outstanding = {[1:$]};
    }
    cp_writes: coverpoint writes {
      bins none = {0};
      bins outstanding = {[1:$]};
    }
  endgroup

  cg_read_latency read_latency_cov = new();
  cg_stream_event stream_event_cov = new();
  cg_stream_reset stream_reset_cov = new();
  longint cycle;
  longint issued[$];
  bit first_beat;
  int reads;
  int writes;

  // Follow the bursts on the port, in order on one ID
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (cycle > 0) stream_reset_cov.sample(reads, writes);
      issued.delete();
      first_beat = 1'b1;
      reads = 0;
      writes = 0;
      cycle = 0;
    end else begin
      cycle++;
      if (axi_req_o.ar_valid && axi_rsp_i.ar_ready) begin
        issued.push_back(cycle);
        reads++;
      end
      if (axi_rsp_i.r_valid && axi_req_o.r_ready) begin
        if (first_beat && issued.size() > 0) read_latency_cov.sample(int'(cycle - issued.pop_front()));
        first_beat = axi_rsp_i.r_last;
        if (axi_rsp_i.r_last && reads > 0) reads--;
      end
      if (axi_req_o.aw_valid && axi_rsp_i.aw_ready) writes++;
      if (axi_rsp_i.b_valid && axi_req_o.b_ready && writes > 0) writes--;
      if (stream_events_o != '0) stream_event_cov.sample(stream_events_o);
    end
  end
endmodule

// Map answer in the cycle that a hit in its slot is classified, the last cycle it can arrive
module jd_cov_map_mon #(
    parameter int unsigned SlotWidth = 5
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 hit_read_i,
    input logic [SlotWidth-1:0] use_slot_i,
    input logic                 map_answer_i,
    input logic [SlotWidth-1:0] map_answer_slot_i
);
  covergroup cg_map_deadline with function sample(bit at_deadline);
    cp_answer: coverpoint at_deadline {bins with_first_hit = {1};}
  endgroup

  cg_map_deadline map_deadline_cov = new();

  always @(posedge clk_i) begin
    if (rst_ni && hit_read_i && map_answer_i && map_answer_slot_i == use_slot_i) begin
      map_deadline_cov.sample(1'b1);
    end
  end
endmodule

// Host backpressure inside and across traces, and reset in mid-trace
module jd_cov_top_mon (
    input logic clk_i,
    input logic rst_ni,
    input logic m_axis_tvalid_o,
    input logic m_axis_tready_i,
    input logic m_axis_tlast_o
);
  covergroup cg_host_stall with function sample(bit in_trace, bit across, int run);
    cp_inside: coverpoint in_trace {bins inside_trace = {1};}
    cp_across: coverpoint across {bins across_traces = {1};}
    cp_run: coverpoint run {
      bins short_stall = {[1:15]};
      bins long_stall = {[64:$]};
    }
  endgroup

  covergroup cg_reset_trace with function sample(bit frame_open);
    cp_frame: coverpoint frame_open {
      bins between_traces = {0};
      bins mid_trace = {1};
    }
  endgroup

  cg_host_stall host_stall_cov = new();
  cg_reset_trace reset_trace_cov = new();
  bit frame_open;
  bit last_stalled;
  bit started;
  int run;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      if (started) reset_trace_cov.sample(frame_open);
      frame_open = 1'b0;
      last_stalled = 1'b0;
      run = 0;
    end else begin
      started = 1'b1;

      // A stall on the first beat of a trace that follows a stalled last beat spans two traces
      if (m_axis_tvalid_o && !m_axis_tready_i) begin
        run++;
        host_stall_cov.sample(frame_open, !frame_open && last_stalled, run);
      end
      if (m_axis_tvalid_o && m_axis_tready_i) begin
        last_stalled = m_axis_tlast_o && run > 0;
        frame_open = !m_axis_tlast_o;
      end
      if (!m_axis_tvalid_o || m_axis_tready_i) run = 0;
    end
  end
endmodule

// Compressor block positions, set switches, saturation and launch modes
module jd_cov_comp_mon (
    input logic                        clk_i,
    input logic                        rst_ni,
    input jd_pkg::launch_regs_t        launch_regs_i,
    input jd_pkg::ring_t               ring_i,
    input jd_pkg::dc_bin_t             dc_i,
    input logic                        dc_unsettled_i,
    input jd_pkg::dc_bin_t             pc_o,
    input logic [jd_pkg::CompSets-1:0] comp_busy_o,
    input jd_pkg::comp_events_t        comp_events_o
);
  localparam int Hop = jd_pkg::CompHop;

  covergroup cg_comp_block with function sample(int position, bit last, int blocks);
    cp_position: coverpoint position {
      bins first = {0};
      bins middle = {[1 : Hop - 2]};
      bins last_of_hop = {Hop - 1};
    }
    cp_pulse_end: coverpoint position iff (last) {
      bins first = {0};
      bins middle = {[1 : Hop - 2]};
      bins last_of_hop = {Hop - 1};
    }
    cp_blocks: coverpoint blocks iff (last) {
      bins one = {1};
      bins two = {2};
      bins several = {[3 : $]};
    }
  endgroup

  covergroup cg_comp_set with function sample(bit switched, bit other_busy, int set);
    cp_switch: coverpoint switched {bins same_set = {0}; bins switched_set = {1};}
    cp_other_busy: coverpoint other_busy iff (switched) {bins other_set_busy = {1};}
    cp_set: coverpoint set {bins set0 = {0}; bins set1 = {1};}
  endgroup

  covergroup cg_comp_flags with function sample(jd_pkg::comp_events_t events, bit unsettled);
    cp_sat: coverpoint events.sat_bin {bins saturated = {1};}
    cp_ovr: coverpoint events.ovr_bin {bins overrange = {1};}
    cp_unsettled: coverpoint unsettled {bins unsettled_input = {1};}
  endgroup

  covergroup cg_comp_mode with function sample(jd_pkg::launch_mode_e mode);
    cp_mode: coverpoint mode {
      bins gate = {jd_pkg::LAUNCH_GATE};
      bins chirp = {jd_pkg::LAUNCH_CHIRP};
    }
  endgroup

  cg_comp_block block_cov = new();
  cg_comp_set set_cov = new();
  cg_comp_flags flags_cov = new();
  cg_comp_mode mode_cov = new();
  bit seen_pulse;
  bit last_set;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_pulse = 1'b0;
    end else begin
      // Input bins and the pulse's set
      if (dc_i.hdr.valid && dc_i.hdr.sop) begin
        jd_pkg::cfg_t cfg;
        cfg = ring_i[dc_i.hdr.ring_idx].cfg;
        mode_cov.sample(launch_regs_i.launch_mode);
        if (launch_regs_i.launch_mode == jd_pkg::LAUNCH_CHIRP) begin
          if (seen_pulse) begin
            set_cov.sample(cfg.comp_set != last_set, comp_busy_o[!cfg.comp_set], int'(cfg.comp_set));
          end
          seen_pulse = 1'b1;
          last_set = cfg.comp_set;
        end
      end
      if (launch_regs_i.launch_mode == jd_pkg::LAUNCH_CHIRP && dc_i.hdr.valid && dc_unsettled_i) begin
        flags_cov.sample('0, 1'b1);
      end

      // Output bins by position in their block
      if (launch_regs_i.launch_mode == jd_pkg::LAUNCH_CHIRP && pc_o.hdr.valid) begin
        block_cov.sample(int'(pc_o.hdr.bin) % Hop, pc_o.hdr.eop, int'(pc_o.hdr.bin) / Hop + 1);
        if (comp_events_o != '0) flags_cov.sample(comp_events_o, 1'b0);
      end
    end
  end
endmodule

// H coefficient writes taken and refused at the register port
module jd_cov_hwrite_mon (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [jd_pkg::ApbAddrWidth-1:0] paddr_i,
    input logic                            psel_i,
    input logic                            penable_i,
    input logic                            pwrite_i,
    input logic                            pready_o,
    input logic                            pslverr_o
);
  localparam logic [11:0] RegHDataQ = 12'h350;

  covergroup cg_h_write with function sample(bit refused);
    cp_write: coverpoint refused {bins taken = {0}; bins refused = {1};}
  endgroup

  cg_h_write h_write_cov = new();

  always @(posedge clk_i) begin
    if (rst_ni && psel_i && penable_i && pready_o && pwrite_i && paddr_i == RegHDataQ) begin
      h_write_cov.sample(pslverr_o);
    end
  end
endmodule

bind jd_control jd_cov_control_mon u_cov_control_mon (.*);
bind jd_phase_demod jd_cov_demod_mon u_cov_demod_mon (.*);
bind jd_state_streamer jd_cov_stream_mon u_cov_stream_mon (.*);
bind jd_stream_read jd_cov_map_mon #(
    .SlotWidth(SlotWidth)
) u_cov_map_mon (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .hit_read_i(ro_d.read),
    .use_slot_i(use_slot),
    .map_answer_i(map_answer_i),
    .map_answer_slot_i(map_answer_slot_i)
);
bind jd_top jd_cov_top_mon u_cov_top_mon (.*);
bind jd_pulse_compress jd_cov_comp_mon u_cov_comp_mon (.*);
bind jd_control jd_cov_hwrite_mon u_cov_hwrite_mon (.*);

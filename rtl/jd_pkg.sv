// Jackdaw-DAS shared definitions

package jd_pkg;

  // Sample path widths
  localparam int unsigned AdcWidth = 14;
  localparam int unsigned AdcLanes = 2;
  localparam int unsigned TrimWidth = 16;
  localparam int unsigned IqWidth = 15;
  localparam int unsigned PhaseWidth = 32;
  localparam int unsigned StepWidth = 16;
  localparam int unsigned HpWidth = 30;
  localparam int unsigned HpFracBits = 8;
  localparam int unsigned TagWidth = 4;
  localparam int unsigned SeqWidth = 16;
  localparam int unsigned OutWidth = 16;
  localparam int unsigned MagWidth = 16;
  localparam int unsigned ExpWidth = 5;

  // Window geometry
  localparam int unsigned MaxBins = 131072;
  localparam int unsigned BinWidth = 17;
  localparam int unsigned LenWidth = 18;
  localparam int unsigned OffsetWidth = 22;
  localparam int unsigned AlignWidth = 4;
  localparam int unsigned RecordsPerBurst = 32;
  localparam int unsigned BurstIndexWidth = 12;

  // Configuration ring
  localparam int unsigned RingDepth = 4;
  localparam int unsigned RingIdxWidth = 2;

  // Time base
  localparam int unsigned SecWidth = 48;
  localparam int unsigned NsWidth = 30;
  localparam int unsigned FracWidth = 32;
  localparam int unsigned AddendNsWidth = 4;
  localparam int unsigned PeriodNsWidth = 24;
  localparam int unsigned ResidualWidth = 16;
  localparam int unsigned SerBins = 8;
  localparam int unsigned SerBinWidth = 3;
  localparam int unsigned NsPerSecond = 1_000_000_000;

  // Pin latencies in serializer bins, see the interface specification
  localparam int unsigned PpsOutLatencyBins = 16;
  localparam int unsigned LaunchOutLatencyBins = 16;
  localparam int unsigned ExtLatencyWidth = 8;

  // Matched filter
  localparam int unsigned MfTaps = 32;
  localparam int unsigned MfPhases = 16;
  localparam int unsigned MfSets = 2;
  localparam int unsigned CoefWidth = 16;

  // Chirped launch
  localparam int unsigned AomDacWidth = 14;
  localparam int unsigned DacAmpWidth = 13;
  localparam int unsigned DacLatencyWidth = 6;
  localparam int unsigned ChirpBinsWidth = 10;
  localparam int unsigned MinChirpBins = 16;
  localparam int unsigned MaxChirpBins = 512;
  localparam int unsigned LaunchLeadCycles = 48;
  localparam int unsigned ChirpNcoLag = 20;
  localparam logic signed [31:0] MaxSweepOffset = 32'sh1800_0000;

  // Pulse compression. The formal proofs build a shorter transform with JD_COMP_LENGTH, and
  // every other build keeps 1,024 points.
`ifdef JD_COMP_LENGTH
  localparam int unsigned CompLength = `JD_COMP_LENGTH;
`else
  localparam int unsigned CompLength = 1024;
`endif
  localparam int unsigned CompHop = CompLength / 2;
  localparam int unsigned CompBinsWidth = 10;
  localparam int unsigned MinCompBins = 16;
  localparam int unsigned MaxCompBins = 512;
  localparam int unsigned CompShiftWidth = 5;
  localparam int unsigned CompSets = 2;
  localparam int unsigned HCoefWidth = 18;
  localparam int unsigned HAddrWidth = 10;
  localparam int unsigned CompLatency = 3328;

  // Bus widths
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxisDataWidth = 128;
  localparam int unsigned AxisKeepWidth = AxisDataWidth / 8;
  localparam int unsigned DacWidth = 20;
  localparam int unsigned CountWidth = 32;

  // Fixed latency from a record request to its response, in cycles
  localparam int unsigned RecReadLatency = 8;

  // Invalid output code
  localparam logic signed [OutWidth-1:0] InvalidCode = 16'sh8000;

  // Trace framing
  localparam logic [15:0] TraceMagic = 16'hDA5C;
  localparam logic [7:0] TraceVersion = 8'h02;

  typedef logic [BinWidth-1:0] bin_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [RingIdxWidth-1:0] ring_idx_t;
  typedef logic [AlignWidth-1:0] align_t;
  typedef logic signed [IqWidth-1:0] iq_t;
  typedef logic [TagWidth-1:0] tag_t;

  // Launch mode, static while pulses are in flight
  typedef enum logic {
    LAUNCH_GATE  = 1'b0,
    LAUNCH_CHIRP = 1'b1
  } launch_mode_e;

  typedef struct packed {
    iq_t i;
    iq_t q;
  } cplx_t;

  // Bin record as stored in external memory
  typedef struct packed {
    cplx_t prev_x;
    cplx_t prev_y;
    logic [PhaseWidth-1:0] phase;
    logic signed [HpWidth-1:0] hp;
    tag_t tag;
    logic reinit;
    logic faded;
  } record_t;

  // Output selection
  typedef enum logic [1:0] {
    OUT_PHASE = 2'd0,
    OUT_STRAIN_RATE = 2'd1,
    OUT_RAW_DIFF = 2'd2
  } out_mode_e;

  // Record status returned by the streamer
  typedef enum logic [2:0] {
    REC_HIT = 3'd0,
    REC_LATE = 3'd1,
    REC_SKIPPED = 3'd2,
    REC_STALE = 3'd3,
    REC_RERR = 3'd4,
    REC_REINIT = 3'd5
  } rec_status_e;

  // Per-pulse configuration snapshot
  typedef struct packed {
    logic [PeriodNsWidth-1:0] period_ns;
    logic [FracWidth-1:0] period_frac;
    logic [OffsetWidth-1:0] win_offset;
    len_t win_length;
    logic [AxiAddrWidth-13:0] state_base;
    logic [31:0] nco_inc;
    logic mf_set;
    logic [3:0] mf_shift;
    logic [31:0] fade_thresh;
    logic [8:0] gauge;
    logic [4:0] hp_k;
    out_mode_e out_mode;
    logic [2:0] avg_log2;
    logic [4:0] out_shift;
    len_t trace_start;
    len_t trace_count;
    len_t trace_stride;
    logic [9:0] gate_bins;
    logic signed [31:0] chirp_f0;
    logic signed [31:0] chirp_rate;
    logic [ChirpBinsWidth-1:0] chirp_bins;
    logic [DacAmpWidth-1:0] dac_amp;
    logic [CompBinsWidth-1:0] comp_bins;
    logic comp_set;
    logic [CompShiftWidth-1:0] comp_shift;
  } cfg_t;

  // Configuration ring entry
  typedef struct packed {
    logic valid;
    logic reinit;
    logic hp_reset;
    logic [SeqWidth-1:0] seq;
    cfg_t cfg;
  } ring_entry_t;

  typedef ring_entry_t [RingDepth-1:0] ring_t;

  // Pulse sideband carried with the samples
  typedef struct packed {
    logic win;
    logic sop;
    logic eop;
    ring_idx_t ring_idx;
    align_t align;
  } side_t;

  // ADC capture output, one beat per cycle
  typedef struct packed {
    logic signed [AdcLanes-1:0][TrimWidth-1:0] x;
    logic signed [AdcLanes-1:0][TrimWidth-1:0] y;
    logic ovr;
    side_t side;
  } adc_beat_t;

  // Per-bin header shared by every bin stream
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    ring_idx_t ring_idx;
    bin_t bin;
  } bin_hdr_t;

  // Downconverter output, at most one per bin slot
  typedef struct packed {
    bin_hdr_t hdr;
    logic ovr;
    cplx_t x;
    cplx_t y;
  } dc_bin_t;

  // Record request and response
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    ring_idx_t ring_idx;
    bin_t bin;
  } rec_req_t;

  typedef struct packed {
    logic valid;
    rec_status_e status;
    record_t record;
  } rec_rsp_t;

  // New record towards the streamer
  typedef struct packed {
    logic valid;
    logic sop;
    logic eop;
    ring_idx_t ring_idx;
    bin_t bin;
    record_t record;
  } rec_wr_t;

  // Phase demodulator output
  typedef struct packed {
    bin_hdr_t hdr;
    logic ovr;
    rec_status_e status;
    logic faded;
    logic signed [StepWidth-1:0] step;
    logic [PhaseWidth-1:0] phase;
    logic [MagWidth-1:0] mag;
    logic signed [ExpWidth-1:0] mag_exp;
    record_t record;
  } demod_bin_t;

  // Gauge filter output
  typedef struct packed {
    bin_hdr_t hdr;
    logic signed [OutWidth-1:0] value;
    logic stream_invalid;
    logic edge_invalid;
    logic faded;
    logic ovr;
  } gauge_bin_t;

  // Per-pulse bin counts
  typedef struct packed {
    logic valid;
    ring_idx_t ring_idx;
    len_t stream_invalid;
    len_t edge_invalid;
    len_t faded;
    len_t ovr;
  } pulse_counts_t;

  // Launch event
  typedef struct packed {
    logic valid;
    logic [SerBinWidth-1:0] ser_bin;
    ring_idx_t ring_idx;
  } launch_t;

  // Launch descriptor towards the packer
  typedef struct packed {
    logic valid;
    ring_idx_t ring_idx;
    logic [47:0] pulse_index;
    logic [SecWidth-1:0] sec;
    logic [NsWidth-1:0] ns;
    logic [ResidualWidth-1:0] residual;
    logic locked;
    logic holdover;
    logic ref_lost;
  } launch_desc_t;

  // Capture descriptor towards the packer
  typedef struct packed {
    logic valid;
    ring_idx_t ring_idx;
    align_t align;
  } cap_desc_t;

  // Time
  typedef struct packed {
    logic [SecWidth-1:0] sec;
    logic [NsWidth-1:0] ns;
    logic [FracWidth-1:0] frac;
  } tai_t;

  // Signed time step
  typedef struct packed {
    logic valid;
    logic signed [SecWidth-1:0] sec;
    logic signed [NsWidth:0] ns;
    logic [FracWidth-1:0] frac;
  } step_t;

  // Frequency addend, ns and 2^-32 ns
  typedef struct packed {
    logic [AddendNsWidth-1:0] ns;
    logic [FracWidth-1:0] frac;
  } addend_t;

  // Time base registers
  typedef struct packed {
    addend_t addend;
    logic [NsWidth-1:0] ref_interval;
    logic [15:0] pps_width;
    logic [ExtLatencyWidth-1:0] ser_latency;
    logic [ExtLatencyWidth-1:0] des_latency;
  } tb_regs_t;

  // Scheduler commands
  typedef struct packed {
    logic arm;
    logic disarm;
    logic [SecWidth-1:0] t0_sec;
    logic [NsWidth-1:0] t0_ns;
  } sched_cmd_t;

  typedef struct packed {
    logic armed;
    logic [47:0] pulse_index;
  } sched_status_t;

  // Servo registers
  typedef struct packed {
    logic loop_en;
    logic dac_manual;
    logic dac_write;
    logic [DacWidth-1:0] dac_word;
    logic [7:0] dac_div;
    logic [7:0] glitch_min;
    logic [15:0] accept_win;
    logic [15:0] kp;
    logic [15:0] ki;
    logic [15:0] lock_thresh;
    logic [7:0] lock_count;
    logic [7:0] loss_count;
    logic [4:0] kp_shift;
    logic [4:0] ki_shift;
    logic [3:0] avg_log2;
    logic [15:0] freq_gain;
    logic [4:0] freq_shift;
  } servo_regs_t;

  // Servo loop states
  typedef enum logic [2:0] {
    SERVO_OFF = 3'd0,
    SERVO_ACQ_WAIT = 3'd1,
    SERVO_ACQ_FIRST = 3'd2,
    SERVO_ACQ_SECOND = 3'd3,
    SERVO_STEP = 3'd4,
    SERVO_TRACK = 3'd5,
    SERVO_LOCKED = 3'd6,
    SERVO_HOLDOVER = 3'd7
  } servo_state_e;

  // Servo phase error in 2^-16 ns, with its step and tests
  localparam int unsigned ServoErrWidth = NsWidth + 1 + 16;

  typedef struct packed {
    logic valid;
    logic signed [ServoErrWidth-1:0] e16;
    logic signed [31:0] e32;
    logic under;
    logic in_window;
    logic out_of_range;
    logic signed [NsWidth:0] step_ns;
    logic [FracWidth-1:0] step_frac;
  } servo_err_t;

  // Servo word operations
  typedef enum logic [2:0] {
    WORD_NONE = 3'd0,
    WORD_SEED = 3'd1,
    WORD_FREQ = 3'd2,
    WORD_LOOP = 3'd3,
    WORD_HOLD = 3'd4
  } servo_op_e;

  typedef struct packed {
    logic locked;
    logic holdover;
    logic ref_lost;
    logic ts_valid;
    tai_t ref_ts;
    logic signed [31:0] phase_err;
    logic [DacWidth-1:0] dac_avg;
    logic dac_busy;
  } servo_status_t;

  // Capture registers
  typedef struct packed {
    logic signed [15:0] x_offset;
    logic [15:0] x_gain;
    logic signed [15:0] y_offset;
    logic [15:0] y_gain;
    logic tp_enable;
    logic tp_prbs;
    logic tp_clear;
  } cap_regs_t;

  typedef struct packed {
    logic tp_lock_x;
    logic tp_lock_y;
    logic [CountWidth-1:0] tp_err_x;
    logic [CountWidth-1:0] tp_err_y;
  } cap_status_t;

  // Coefficient memory write
  typedef struct packed {
    logic valid;
    logic set;
    logic [3:0] phase;
    logic [4:0] tap;
    logic signed [CoefWidth-1:0] data;
  } coef_wr_t;

  // Compressor coefficient write, one complex H value
  typedef struct packed {
    logic valid;
    logic set;
    logic [HAddrWidth-1:0] addr;
    logic signed [HCoefWidth-1:0] i;
    logic signed [HCoefWidth-1:0] q;
  } h_wr_t;

  // Static launch registers
  typedef struct packed {
    launch_mode_e launch_mode;
    logic [DacLatencyWidth-1:0] dac_latency;
  } launch_regs_t;

  // Event strobes towards the counters, one cycle each
  typedef struct packed {
    logic ovr_bin;
    logic tp_err;
    logic win_overlap;
  } cap_events_t;

  typedef struct packed {
    logic fade;
  } demod_events_t;

  typedef struct packed {
    logic late;
    logic skipped;
    logic stale;
    logic rerr_bin;
    logic rerr;
    logic dropped;
    logic berr;
  } stream_events_t;

  typedef struct packed {
    logic sat_bin;
    logic ovr_bin;
  } comp_events_t;

  typedef struct packed {
    logic host_lost;
    logic trace_skipped;
  } packer_events_t;

  typedef struct packed {
    logic launch_skipped;
    logic step_disarm;
    logic arm_refused;
    logic launched;
  } sched_events_t;

  typedef struct packed {
    logic glitch;
    logic doubled;
    logic missing;
    logic outside;
    logic ref_loss;
    logic lock_gained;
    logic lock_lost;
    logic ref_return;
    logic ts_new;
  } servo_events_t;

  // Servo loop state and its outputs, as the state machine builds them
  typedef struct packed {
    servo_state_e state;
    logic seen;
    logic [7:0] lock_run;
    logic [7:0] miss_run;
    logic holdover;
    logic signed [ServoErrWidth-1:0] first;
    logic signed [31:0] phase_err;
    servo_events_t events;
    servo_op_e op;
  } servo_fsm_t;

  // AXI4 manager request and response
  typedef struct packed {
    logic [AxiIdWidth-1:0] id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiDataWidth/8-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic aw_valid;
    axi_ax_t aw;
    logic w_valid;
    axi_w_t w;
    logic b_ready;
    logic ar_valid;
    axi_ax_t ar;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [AxiIdWidth-1:0] b_id;
    logic [1:0] b_resp;
    logic ar_ready;
    logic r_valid;
    logic [AxiIdWidth-1:0] r_id;
    logic [AxiDataWidth-1:0] r_data;
    logic [1:0] r_resp;
    logic r_last;
  } axi_rsp_t;

  // AXI4-Stream master
  typedef struct packed {
    logic valid;
    logic [AxisDataWidth-1:0] data;
    logic [AxisKeepWidth-1:0] keep;
    logic last;
  } axis_t;

endpackage

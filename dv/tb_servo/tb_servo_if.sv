// Servo bench signals

interface tb_servo_if;
  import jd_pkg::*;

  logic clk;
  logic rst_n;
  longint cycle;

  // Inputs of the units
  tb_regs_t tb_regs;
  servo_regs_t servo_regs;
  step_t sw_step;
  sched_cmd_t sched_cmd;
  ring_t ring;
  ring_idx_t ring_cur_idx;

  // Outputs of the units
  tai_t time_now;
  step_t step_applied;
  logic [NsWidth-1:0] ref_phase_ns;
  logic step_busy;
  logic [SerBins-1:0] pps_out;
  step_t servo_step;
  servo_status_t servo_status;
  servo_events_t servo_events;
  logic [SerBins-1:0] launch_word;
  launch_t launch;
  sched_status_t sched_status;
  sched_events_t sched_events;
endinterface

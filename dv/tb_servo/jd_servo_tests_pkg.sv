// Servo bench test sequences

package jd_servo_tests_pkg;
  import jd_pkg::*;
  import jd_env_pkg::*;

  class jd_servo_tests;
    virtual tb_servo_if bus;
    jd_servo_plant plant;
    jd_servo_model model;
    jd_rng rng;
    int unsigned seed;
    string test_name;
    longint max_cycles;
    int unsigned failures;

    // Plant and timing settings
    int unsigned ser_latency;
    int unsigned des_latency;
    longint ref_interval_ns;
    real offset_ppm;
    real walk_ppb;
    real ref_phase_ns;

    // Event log from the servo's strobes
    int event_count[string];
    longint lock_cycles[$];
    longint unlock_cycles[$];
    longint servo_step_cycles[$];
    step_t servo_steps[$];
    longint applied_step_cycles[$];

    // Interval ends seen on ref_phase_ns
    longint port_ends[$];
    bit phase_past_half;
    bit last_locked;
    tai_t ts_values[$];
    longint ts_cycles[$];

    // Model inputs and observed outputs for the comparison
    bit model_on;
    int model_ts_next;
    longint loop_on_cycle;
    jd_servo_model::event_t seen_events[$];
    jd_servo_model::event_t seen_flags[$];
    jd_servo_model::event_t front_events[$];
    jd_servo_model::value_t expected_ts[$];
    longint expected_arrival[$];
    logic [2:0] last_flags;
    int ts_checked;
    jd_servo_model::value_t phase_log[$];

    // Launch edges at the pin, in the block's time
    bit launch_last;
    int launch_skips;
    jd_servo_model::tu_t launch_pin[$];

    // Time never moves backward except at an applied step
    tai_t last_time;
    longint step_effect_cycle;
    int time_backward;
    int high_edges;

`include "jd_servo_tasks.svh"
`include "jd_servo_tests.svh"
`include "jd_servo_cases.svh"
`include "jd_servo_acq_cases.svh"
  endclass
endpackage

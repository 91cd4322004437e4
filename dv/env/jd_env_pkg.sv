// Top-level verification environment

package jd_env_pkg;
  import jd_pkg::*;

  `include "jd_rng.svh"
  `include "jd_apb_driver.svh"
  `include "jd_axi_mem.svh"
  `include "jd_axis_sink.svh"
  `include "jd_ser_link.svh"
  `include "jd_plant.svh"
  `include "jd_servo_model.svh"
  `include "jd_synth.svh"
  `include "jd_comp_model.svh"
  `include "jd_dac_model.svh"
  `include "jd_ref_model.svh"
  `include "jd_rand_stats.svh"
  `include "jd_rand_pulse.svh"
  `include "jd_rand_mem.svh"
  `include "jd_rand_host.svh"
  `include "jd_rand_pps.svh"
  `include "jd_rand_scene.svh"
  `include "jd_front_model.svh"
  `include "jd_coverage.svh"
  `include "jd_scoreboard.svh"
  `include "jd_env.svh"
endpackage

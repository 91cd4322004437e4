// Gauge and packer test classes

package jd_gauge_pkg;
  import jd_pkg::*;
  import jd_env_pkg::*;

  `include "jd_gauge_model.svh"
endpackage

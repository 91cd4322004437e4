// Timing unit definitions

package jd_tb_pkg;

  // Cycles from a step request to the first stepped cycle, and notice given on step_o
  localparam int unsigned StepLatency = 64;
  localparam int unsigned StepNotice = 7;

  // Reference interval limits in ns
  localparam int unsigned RefIntervalMin = 1000;

  // Width of addend multiples, in 2^-32 ns (or 2^-35 ns for eighths)
  localparam int unsigned MultWidth = 45;
  localparam int unsigned NumMultiples = 17;

  // Signed span of time: whole ns and an unsigned fraction
  typedef struct packed {
    logic signed [31:0] ns;
    logic [31:0] frac;
  } span_t;

  typedef logic [MultWidth-1:0] mult_t;
  typedef mult_t [NumMultiples-1:0] multiples_t;

  // Return minus the addend as a span
  function automatic span_t span_neg_addend(jd_pkg::addend_t addend);
    span_t result;
    result.frac = -addend.frac;
    result.ns   = -$signed({28'd0, addend.ns}) - $signed({31'd0, addend.frac != '0});
    return result;
  endfunction

endpackage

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

  // Placement of a value in the next cycle, in 2^-35 ns with whole ns below 256
  localparam int unsigned PlaceWidth = 43;
  localparam int unsigned PlaceNsBits = 7;
  localparam int unsigned PlaceFirst = 8;

  typedef struct packed {
    logic in_range;
    logic [2:0] bin;
  } place_t;

  typedef mult_t [PlaceFirst:0] window_t;

  // Return minus the addend as a span
  function automatic span_t span_neg_addend(jd_pkg::addend_t addend);
    span_t result;
    result.frac = -addend.frac;
    result.ns   = -$signed({28'd0, addend.ns}) - $signed({31'd0, addend.frac != '0});
    return result;
  endfunction

  // Scale a small value and its held fraction carry to placement units
  function automatic logic [PlaceWidth-1:0] place_scaled(span_t value, logic carry);
    logic [PlaceNsBits:0] whole;
    whole = {1'b0, value.ns[PlaceNsBits-1:0]} + (PlaceNsBits + 1)'(carry);
    return {whole, value.frac, 3'b000};
  endfunction

  // Place a scaled value against nine consecutive multiples of the addend eighth
  function automatic place_t place(logic near, logic [PlaceWidth-1:0] scaled, window_t window);
    logic [8:0] above;
    place_t result;
    for (int j = 0; j <= 8; j++) begin
      above[j] = near && (scaled >= PlaceWidth'(window[j]));
    end
    result.in_range = above[0] && !above[8];
    result.bin = 3'(32'(above[1]) + 32'(above[2]) + 32'(above[3]) + 32'(above[4]) +
                    32'(above[5]) + 32'(above[6]) + 32'(above[7]));
    return result;
  endfunction

  // Place a running count against a window of one addend and eighths of the next
  function automatic place_t place_count(span_t value, logic carry, window_t window);
    logic near;
    near = value.ns[31:PlaceNsBits] == '0;
    return place(near, place_scaled(value, carry), window);
  endfunction

  // Place a running count between two bounds only, for a countdown without bins
  function automatic place_t place_count_range(span_t value, logic carry, mult_t low, mult_t high);
    logic near;
    logic [PlaceWidth-1:0] scaled;
    place_t result;
    near = value.ns[31:PlaceNsBits] == '0;
    scaled = place_scaled(value, carry);
    result.in_range = near && (mult_t'(scaled) >= low) && (mult_t'(scaled) < high);
    result.bin = '0;
    return result;
  endfunction

  // Place a value that is loaded in the next cycle, one addend ahead
  // Every bound less the first is a whole number of eighths of the addend, so adding the first bound
  // to the value places it against 0 to 8 eighths exactly.
  function automatic place_t place_load(span_t value, window_t window);
    logic near;
    logic [PlaceWidth-1:0] scaled;
    near   = value.ns[31:PlaceNsBits] == '0;
    scaled = place_scaled(value, 1'b0) + PlaceWidth'(window[0]);
    return place(near, scaled, window);
  endfunction

endpackage

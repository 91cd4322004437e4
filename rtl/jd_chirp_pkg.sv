// Chirp generator definitions

package jd_chirp_pkg;

  // Chirp phase in 2^-48 cycles, added in two halves
  localparam int unsigned ChirpPhaseWidth = 48;
  localparam int unsigned HalfWidth = ChirpPhaseWidth / 2;

  // Phase at the cosine table, 2^-22 cycles
  localparam int unsigned TurnWidth = 22;
  localparam int unsigned CosAddrWidth = 8;
  localparam int unsigned TableOffsetWidth = TurnWidth - 2 - CosAddrWidth;
  localparam int unsigned CosValueWidth = 17;
  localparam int unsigned SlopeWidth = 12;
  localparam int unsigned SlopeProductWidth = SlopeWidth + 1 + TableOffsetWidth;

  // Slope times offset is in 2^-31 of full scale, the level in 2^-18
  localparam int unsigned SlopeShift = 13;
  localparam int unsigned LevelFracBits = 18;
  localparam int unsigned LevelShift = LevelFracBits - 16;
  localparam int unsigned LevelWidth = LevelFracBits + 2;
  localparam int unsigned AmpWidth = jd_pkg::DacAmpWidth + 1;
  localparam int unsigned SampleProductWidth = LevelWidth + AmpWidth;

  // Cycles from a port cycle to its NCO phase on the downconverter's nco_phase_o
  localparam int unsigned NcoPhaseLag = 7;

  // Cycles from a lower-half load, and from the phase sum, to the output of that sample
  localparam int unsigned LoadLead = 10;
  localparam int unsigned SumLead = 8;

  // Launch handling
  typedef enum logic [1:0] {
    GEN_IDLE  = 2'd0,
    GEN_SETUP = 2'd1,
    GEN_WAIT  = 2'd2,
    GEN_RUN   = 2'd3
  } gen_state_e;

  typedef struct packed {
    logic [HalfWidth-1:0] hi;
    logic [HalfWidth-1:0] lo;
  } split_t;

  // Start values of one lane's phase and phase step
  typedef struct packed {
    split_t phase;
    split_t step;
  } seed_t;

endpackage

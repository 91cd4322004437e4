// Downconverter definitions

package jd_dc_pkg;

  // Word widths
  localparam int unsigned SampleWidth = jd_pkg::TrimWidth;
  localparam int unsigned NcoAddrWidth = 12;
  localparam int unsigned SineWidth = 16;
  localparam int unsigned MixWidth = 18;
  localparam int unsigned MixShift = 14;
  localparam int unsigned HbCoefWidth = 17;
  localparam int unsigned HbShift = 17;
  localparam int unsigned HbWidth = 18;
  localparam int unsigned MfProductWidth = HbWidth + jd_pkg::CoefWidth;
  // The half-band bound (|u| <= 131,062) times 32 coefficients of at most 2^15 stays below 2^37
  localparam int unsigned MfSumWidth = 38;
  localparam int unsigned MfBaseShift = 12;
  localparam int unsigned MfShiftWidth = 4;

  // Cycles from the newest sample back to the oldest that the filters of one bin use
  localparam int unsigned FilterReach = 53;
  localparam int unsigned SettleWidth = $clog2(FilterReach + 1);

  // Half-band coefficients, centre tap 2^16, each set sums to 2^17
  localparam int unsigned Hb1Pairs = 4;
  localparam int unsigned Hb2Pairs = 10;
  localparam logic signed [HbCoefWidth-1:0] Hb1Coef[Hb1Pairs] = '{
      17'sd39738,
      -17'sd8870,
      17'sd2222,
      -17'sd322
  };
  localparam logic signed [HbCoefWidth-1:0] Hb2Coef[Hb2Pairs] = '{
      17'sd41373,
      -17'sd12891,
      17'sd6747,
      -17'sd3903,
      17'sd2275,
      -17'sd1272,
      17'sd661,
      -17'sd307,
      17'sd120,
      -17'sd35
  };

  // Coefficient memory, four taps per word
  localparam int unsigned CoefLanes = 4;
  localparam int unsigned CoefAddrWidth = 8;
  localparam int unsigned CoefWordWidth = CoefLanes * jd_pkg::CoefWidth;

  typedef logic signed [MixWidth-1:0] mix_t;
  typedef logic signed [HbWidth-1:0] hb_t;

  typedef struct packed {
    mix_t i;
    mix_t q;
  } mix_cplx_t;

  typedef struct packed {
    hb_t i;
    hb_t q;
  } hb_cplx_t;

  // Sideband of one cycle inside the downconverter
  typedef struct packed {
    logic first;
    logic unsettled;
    logic ovr;
    jd_pkg::side_t side;
  } dc_tag_t;

endpackage

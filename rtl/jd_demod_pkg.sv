// Phase demodulator widths and types

package jd_demod_pkg;

  import jd_pkg::*;

  // Word widths
  localparam int unsigned PartialHighWidth = IqWidth + 7;
  localparam int unsigned PartialLowWidth = IqWidth + 9;
  localparam int unsigned ProductWidth = 2 * IqWidth;
  localparam int unsigned PairWidth = ProductWidth + 1;
  localparam int unsigned SumWidth = ProductWidth + 2;
  localparam int unsigned AbsWidth = SumWidth - 1;
  localparam int unsigned NormWidth = 18;
  localparam int unsigned GuardBits = 4;
  localparam int unsigned CordicWidth = NormWidth + GuardBits + 3;
  localparam int unsigned AngleWidth = 22;
  localparam int unsigned LzWidth = 5;
  localparam int unsigned GainWidth = 16;
  localparam int unsigned ScaledWidth = CordicWidth - 1 + GainWidth;
  localparam int unsigned MagFullWidth = CordicWidth - 1;
  localparam int unsigned CompareWidth = PhaseWidth + MagWidth;
  localparam int unsigned CompareHalf = CompareWidth / 2;

  // CORDIC schedule
  localparam int unsigned Iterations = 16;
  localparam int unsigned CordicStages = Iterations / 2;

  // Side store of the bins in flight
  localparam int unsigned HeldDepth = 16;
  localparam int unsigned HeldIdxWidth = $clog2(HeldDepth);

  // Inverse CORDIC gain, round(2^16 / 1.6467602581)
  localparam logic [GainWidth-1:0] GainInverse = 16'd39797;

  // Micro-rotation angles, round(2^22 * atan(2^-i) / 2pi)
  localparam logic [AngleWidth-1:0] AtanTable[Iterations] = '{
      22'd524288,
      22'd309505,
      22'd163534,
      22'd83012,
      22'd41667,
      22'd20854,
      22'd10430,
      22'd5215,
      22'd2608,
      22'd1304,
      22'd652,
      22'd326,
      22'd163,
      22'd81,
      22'd41,
      22'd20
  };

  localparam logic [AngleWidth-1:0] AnglePi = AngleWidth'(1) << (AngleWidth - 1);
  localparam logic [StepWidth-1:0] StepPi = StepWidth'(1) << (StepWidth - 1);
  localparam logic [AngleWidth-1:0] StepRound = AngleWidth'(1) << (AngleWidth - StepWidth - 1);

  typedef logic [HeldIdxWidth-1:0] held_idx_t;
  typedef logic signed [PartialHighWidth-1:0] partial_high_t;
  typedef logic signed [PartialLowWidth-1:0] partial_low_t;
  typedef logic signed [ProductWidth-1:0] product_word_t;
  typedef logic signed [PairWidth-1:0] pair_word_t;
  typedef logic signed [SumWidth-1:0] sum_word_t;
  typedef logic signed [CordicWidth-1:0] cordic_t;

  typedef struct packed {
    logic valid;
    logic sop;
    ring_idx_t ring_idx;
    held_idx_t entry;
  } ctl_t;

  typedef struct packed {
    bin_hdr_t hdr;
    logic ovr;
    rec_status_e status;
    cplx_t x;
    cplx_t y;
    logic [PhaseWidth-1:0] phase;
    logic signed [HpWidth-1:0] hp;
  } held_t;

  typedef struct packed {
    ctl_t  ctl;
    cplx_t x;
    cplx_t y;
    cplx_t x_prev;
    cplx_t y_prev;
  } meet_t;

  typedef struct packed {
    ctl_t ctl;
    partial_high_t [7:0] high;
    partial_low_t [7:0] low;
  } partial_t;

  typedef struct packed {
    ctl_t ctl;
    product_word_t [7:0] word;
  } product_t;

  typedef struct packed {
    ctl_t ctl;
    pair_word_t [3:0] pair;
  } pair_t;

  typedef struct packed {
    ctl_t ctl;
    sum_word_t re;
    sum_word_t im;
  } sum_t;

  typedef struct packed {
    ctl_t ctl;
    logic [AbsWidth-1:0] re_abs;
    logic [AbsWidth-1:0] im_abs;
    logic re_neg;
    logic y_neg;
    logic im_zero;
  } abs_t;

  typedef struct packed {
    ctl_t ctl;
    logic [SumWidth-1:0] re_shifted;
    logic [SumWidth-1:0] im_shifted;
    logic [7:0] lead_byte;
    logic [1:0] coarse;
    logic zero;
    logic re_neg;
    logic y_neg;
    logic im_zero;
  } coarse_t;

  typedef struct packed {
    ctl_t ctl;
    logic done;
    logic zero;
    logic axis;
    logic re_neg;
    logic [LzWidth-1:0] lz;
    cordic_t x;
    cordic_t y;
    logic [AngleWidth-1:0] angle;
  } vector_t;

  typedef struct packed {
    ctl_t ctl;
    logic zero;
    logic [LzWidth-1:0] lz;
    logic [StepWidth-1:0] step;
    logic [SumWidth-1:0] gain_high;
    logic [SumWidth-1:0] gain_low;
  } gain_t;

  typedef struct packed {
    ctl_t ctl;
    logic zero;
    logic [LzWidth-1:0] lz;
    logic [StepWidth-1:0] step;
    logic [MagFullWidth-1:0] mag_full;
  } scaled_t;

  typedef struct packed {
    ctl_t ctl;
    logic zero;
    logic [StepWidth-1:0] step;
    logic [MagWidth-1:0] mag;
    logic [ExpWidth-1:0] mag_exp;
  } mag_t;

  typedef struct packed {
    ctl_t ctl;
    logic zero;
    logic [StepWidth-1:0] step;
    logic [MagWidth-1:0] mag;
    logic [ExpWidth-1:0] mag_exp;
    logic [CompareWidth-1:0] level;
  } level_t;

  typedef struct packed {
    ctl_t ctl;
    logic zero;
    logic [StepWidth-1:0] step;
    logic [MagWidth-1:0] mag;
    logic [ExpWidth-1:0] mag_exp;
    logic high_less;
    logic high_equal;
    logic low_less;
  } compare_t;

  typedef struct packed {
    ctl_t ctl;
    logic faded;
    logic [StepWidth-1:0] step;
    logic [MagWidth-1:0] mag;
    logic [ExpWidth-1:0] mag_exp;
  } fade_t;

endpackage

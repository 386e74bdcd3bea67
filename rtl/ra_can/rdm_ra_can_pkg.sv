// Widths and constants of the canceller.
package rdm_ra_can_pkg;
  import rdm_ra_pkg::*;

  // SYMBOLS
  localparam int unsigned BURST_MAX = LS_MAX;  // L_sync + R·C never exceeds L_S
  localparam int unsigned SYM_IDX_W = 7;  // burst symbol index
  localparam int unsigned SYM_CNT_W = 8;  // burst symbol count, front end index
  localparam int unsigned RC_W = 8;  // payload symbols
  localparam int unsigned PHASE_IDX_W = 3;  // 8-PSK phase index

  // FRONT END
  localparam int unsigned FE_W = 16;  // m_k, each rail
  localparam int unsigned EARLY_LATE = 16;  // early and late shift, 1/64 symbol

  // ESTIMATES
  localparam int unsigned SEG_COUNT = 16;  // segments of the payload, s = 3 and R·C = 112 need 14
  localparam int unsigned SEG_IDX_W = 4;
  localparam int unsigned EST_SEG_LOG = 3;  // 8-symbol segments in both iterations
  localparam int unsigned LAG_W = 2;  // log2 of the phase slope's lag in segments
  localparam int unsigned Z_W = FE_W + 1;  // m_k turned by a phase index
  localparam int unsigned SUM_W = Z_W + SYM_IDX_W;  // segment sum
  localparam int unsigned MEAN_W = Z_W + 1;  // rounded segment mean
  localparam int unsigned EST_W = 2 * MEAN_W + 5;  // timing error, power and phase slope
  localparam int unsigned GAIN_W = Z_W + 4;  // gain with 4 fractional bits
  localparam int unsigned RECIP_W = 17;  // floor(65536 / d)
  localparam int unsigned GAIN_SPLIT = 12;  // S_j goes to the products in two parts split here
  localparam int unsigned DT_W = 6;  // timing step, 1/64 symbol
  localparam int unsigned DT_MAX = 16;
  localparam int unsigned EL_SCALE = 7404;  // round(2^8 * 64 / early-late slope)
  localparam int unsigned VEC_PRESHIFT = 20;  // phase slope kept to 20 bits ahead of the angle
  localparam int unsigned VEC_XY_W = 25;
  localparam int unsigned ANGLE_W = 24;  // 2^-22 turn
  localparam int unsigned TURN_W = 22;

  // REGENERATION
  localparam int unsigned TAPS = 9;  // symbols under one stored sample
  localparam int unsigned PHASES = 4;  // stored samples a symbol
  localparam int unsigned PULSE_IDX_W = 10;
  localparam int unsigned REGEN_SUM_W = GAIN_W + 16 + 4;  // nine taps of the pulse
  localparam int unsigned ROT_W = GAIN_W + 6;  // rotator rails
  localparam int unsigned CORDIC_STEPS = 16;
  localparam int unsigned CORDIC_INV = 19898;  // round(2^15 / CORDIC gain)
  localparam int unsigned ROT45 = 23170;  // round(2^15 / sqrt(2))
  localparam int unsigned TAU_W = POS_W + 1;  // signed position while it is updated
  localparam int unsigned M_FRAC = 2;  // fractional bits of m_k beyond the stored samples

  typedef enum logic [1:0] {
    PASS_PROMPT = 2'd0,
    PASS_EARLY  = 2'd1,
    PASS_LATE   = 2'd2,
    PASS_GAIN   = 2'd3
  } pass_e;

  // products summed into an estimate, or a gain rounded on its own
  typedef enum logic [2:0] {
    MAC_POWER,
    MAC_SLOPE_RE,
    MAC_SLOPE_IM,
    MAC_ERR_EARLY,
    MAC_ERR_LATE,
    MAC_GAIN_RE,
    MAC_GAIN_IM
  } mac_job_e;

  // round(2^22 * atan(2^-i) / (2*pi))
  function automatic logic signed [ANGLE_W-1:0] atan_step(logic [3:0] index);
    case (index)
      4'd0:    return ANGLE_W'(524288);
      4'd1:    return ANGLE_W'(309505);
      4'd2:    return ANGLE_W'(163534);
      4'd3:    return ANGLE_W'(83012);
      4'd4:    return ANGLE_W'(41667);
      4'd5:    return ANGLE_W'(20854);
      4'd6:    return ANGLE_W'(10430);
      4'd7:    return ANGLE_W'(5215);
      4'd8:    return ANGLE_W'(2608);
      4'd9:    return ANGLE_W'(1304);
      4'd10:   return ANGLE_W'(652);
      4'd11:   return ANGLE_W'(326);
      4'd12:   return ANGLE_W'(163);
      4'd13:   return ANGLE_W'(81);
      4'd14:   return ANGLE_W'(41);
      default: return ANGLE_W'(20);
    endcase
  endfunction

endpackage

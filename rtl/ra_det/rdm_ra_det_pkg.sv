// Widths, the position record and the magnitude approximation of the burst detector.
package rdm_ra_det_pkg;
  import rdm_ra_pkg::*;

  // DATAPATH WIDTHS
  localparam int unsigned X_W = FS_W;  // stored I and Q
  localparam int unsigned MF_ACC_W = 29;  // |acc| <= 2,048 x 73,265
  localparam int unsigned Y_SHIFT = 13;
  localparam int unsigned Y_W = 16;  // |y| <= 18,316
  localparam int unsigned D_SHIFT = 8;
  localparam int unsigned D_W = 24;  // differential product, a rail
  localparam int unsigned C_W = 29;  // correlation, a rail
  localparam int unsigned T_W = 29;  // sum of product magnitudes
  localparam int unsigned F_W = 29;  // correlation magnitude
  localparam int unsigned METRIC_FULL = (1 << METRIC_W) - 1;

  // WINDOW
  // Sized for the largest guard field value, so that an unchecked configuration still ends.
  localparam int unsigned GUARD_FIELD_MAX = (1 << G_W) - 1;
  localparam int unsigned POSITIONS_MAX = 8 * GUARD_FIELD_MAX + 5;
  localparam int unsigned IDX_W = $clog2(POSITIONS_MAX + 1);
  localparam int unsigned OUTPUTS_MAX = POSITIONS_MAX + 4 * (RA_SYNC_MAX - 1);
  localparam int unsigned READS_MAX = OUTPUTS_MAX + 2 * 4 * PULSE_HALF;
  localparam int unsigned READ_CNT_W = $clog2(READS_MAX + 1);
  localparam int unsigned LEAD = 4 * PULSE_HALF + 2;  // samples read ahead of the slot start
  localparam int unsigned LANES = 4;
  localparam int unsigned WORDS = (OUTPUTS_MAX + LANES - 1) / LANES;
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned LANE_W = 2 * D_W;
  localparam int unsigned WORD_W = LANES * LANE_W;
  localparam int unsigned WINDOW = 5;  // F around a position, for the fine timing
  localparam int unsigned FINE_STEPS = 8;  // 1/16 position up to half a position

  // POSITION RECORD
  typedef struct packed {
    logic                       valid;
    logic [IDX_W-1:0]           index;
    logic [WINDOW-1:0][F_W-1:0] fwin;   // F of index-2 .. index+2, [2] is the position
    logic signed [C_W-1:0]      c_re;
    logic signed [C_W-1:0]      c_im;
    logic [T_W-1:0]             total;
  } rec_t;

  // MAGNITUDE
  function automatic logic [C_W-1:0] abs_c(logic signed [C_W-1:0] value);
    return value[C_W-1] ? C_W'(-value) : C_W'(value);
  endfunction

  // max + 3/8 min, applied to the ordered magnitudes of the two rails
  function automatic logic [F_W-1:0] mag_ordered(logic [C_W-1:0] greater, logic [C_W-1:0] lesser);
    logic [C_W+1:0] three;
    three = (C_W + 2)'(lesser) + ((C_W + 2)'(lesser) << 1);
    return F_W'((C_W + 2)'(greater) + (three >> 3));
  endfunction

endpackage

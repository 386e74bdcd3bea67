// Timing phase detector and vote gate, three register stages from W, P and the phase.
module rdm_tim_ped
  import rdm_pkg::*;
  import rdm_tim_pkg::*;
(
    input  logic                     clk,
    input  logic                     enable,
    input  logic signed [WAVE_W-1:0] w_re,
    input  logic signed [WAVE_W-1:0] w_im,
    input  logic        [ PWR_W-1:0] pwr,
    input  logic        [ TAU_W-1:0] tau,       // same item as W and P
    output logic                     vote_up,
    output logic                     vote_down
);

  localparam int unsigned ERROR_W = WAVE_W + TRIG_W + 1;
  localparam int unsigned ERROR_LO = 24;
  localparam int unsigned ERROR_HI = ERROR_W - ERROR_LO;
  localparam int unsigned GATE_W = WAVE_W + 2;  // |Re W| + |Im W| - (P >> 3) - 1
  localparam int unsigned GATE_LO = 17;
  localparam int unsigned GATE_HI = GATE_W - GATE_LO;
  localparam int unsigned DIGITS = 6;  // signed digits of the longest table entry
  localparam int unsigned ROWS = 2 * DIGITS + 1;
  localparam int unsigned ADDERS = ROWS - 2;
  localparam int unsigned QUARTER = 8;
  localparam int unsigned SHIFTS = 13;  // digit weights 2^0 to 2^12

  typedef struct packed {
    logic       used;
    logic       negative;
    logic [3:0] shift;
  } digit_t;

  typedef struct packed {
    logic       negative;
    logic [3:0] step;
  } trig_t;

  localparam digit_t NONE = '0;

  function automatic digit_t plus(logic [3:0] shift);
    return '{used: 1'b1, negative: 1'b0, shift: shift};
  endfunction

  function automatic digit_t minus(logic [3:0] shift);
    return '{used: 1'b1, negative: 1'b1, shift: shift};
  endfunction

  // QUARTER WAVE
  // round(4096 cos(2 pi r / 32)) for r = 0 to 8, in canonical signed digits. The multiplies
  // are built from these digits, so the products stay in carry-save form until the second stage.
  function automatic digit_t [DIGITS-1:0] quarter_digits(logic [3:0] step);
    case (step)
      4'd0:    return {NONE, NONE, NONE, NONE, NONE, plus(12)};  // 4096
      4'd1:    return {NONE, NONE, plus(0), minus(4), minus(6), plus(12)};  // 4017
      4'd2:    return {NONE, NONE, plus(3), minus(6), minus(8), plus(12)};  // 3784
      4'd3:    return {minus(1), plus(4), plus(6), plus(8), minus(10), plus(12)};  // 3406
      4'd4:    return {NONE, plus(4), plus(6), minus(8), minus(10), plus(12)};  // 2896
      4'd5:    return {NONE, NONE, plus(2), minus(5), plus(8), plus(11)};  // 2276
      4'd6:    return {NONE, NONE, minus(0), plus(5), minus(9), plus(11)};  // 1567
      4'd7:    return {NONE, NONE, minus(0), plus(5), minus(8), plus(10)};  // 799
      default: return {DIGITS{NONE}};
    endcase
  endfunction

  // COS[t] by quadrant, and SIN[t] = COS[t - 8]
  function automatic trig_t cos_term(logic [TAU_W-1:0] index);
    logic [3:0] step;
    logic [3:0] mirror;
    step   = {1'b0, index[2:0]};
    mirror = 4'(QUARTER) - step;
    unique case (index[4:3])
      2'd0:    return '{negative: 1'b0, step: step};
      2'd1:    return '{negative: 1'b1, step: mirror};
      2'd2:    return '{negative: 1'b1, step: step};
      default: return '{negative: 1'b0, step: mirror};
    endcase
  endfunction

  // PARTIAL PRODUCTS AND GATE OPERANDS
  trig_t                cos_tau;
  trig_t                sin_tau;
  digit_t [ DIGITS-1:0] cos_digits;
  digit_t [ DIGITS-1:0] sin_digits;
  logic   [ERROR_W-1:0] rows                                        [ROWS + 2 * ADDERS];
  logic   [ERROR_W-1:0] corrections;  // the +1 of every negated row

  assign cos_tau    = cos_term(tau);
  assign sin_tau    = cos_term(tau - TAU_W'(QUARTER));
  assign cos_digits = quarter_digits(cos_tau.step);
  assign sin_digits = quarter_digits(sin_tau.step);

  function automatic logic negated(logic used, logic negative, logic trig_negative);
    return used && (negative ^ trig_negative);
  endfunction

  // Each row picks its copy of W by a one-hot shift decoded from tau. A shifter would be
  // slower, because the decode would then fan out through four mux levels.
  function automatic logic [ERROR_W-1:0] digit_row(logic signed [WAVE_W-1:0] w, digit_t digit,
                                                   logic trig_negative);
    logic [ERROR_W-1:0] row;
    row = '0;
    for (int shift = 0; shift < int'(SHIFTS); shift++) begin
      if (digit.used && digit.shift == 4'(shift)) begin
        row = row | (ERROR_W'(w) << shift);
      end
    end
    return row ^ {ERROR_W{negated(digit.used, digit.negative, trig_negative)}};
  endfunction

  // Rows are reduced three into two in order, so the last two hold Im(W) COS + Re(W) SIN.
  always_comb begin
    corrections = '0;
    for (int digit = 0; digit < int'(DIGITS); digit++) begin
      rows[2*digit] = digit_row(w_im, cos_digits[digit], cos_tau.negative);
      rows[2*digit+1] = digit_row(w_re, sin_digits[digit], sin_tau.negative);
      corrections = corrections +
          ERROR_W'(negated(cos_digits[digit].used, cos_digits[digit].negative, cos_tau.negative)) +
          ERROR_W'(negated(sin_digits[digit].used, sin_digits[digit].negative, sin_tau.negative));
    end
    rows[ROWS-1] = corrections;

    for (int adder = 0; adder < int'(ADDERS); adder++) begin
      rows[ROWS+2*adder] = rows[3*adder] ^ rows[3*adder+1] ^ rows[3*adder+2];
      rows[ROWS+2*adder+1] = ((rows[3*adder] & rows[3*adder+1]) |
                              (rows[3*adder] & rows[3*adder+2]) |
                              (rows[3*adder+1] & rows[3*adder+2])) << 1;
    end
  end

  // The gate compares |Re W| + |Im W| with P >> VOTE_SHIFT. Each magnitude is taken as the
  // ones' complement plus its sign bit, and both sign bits enter as carries.
  logic [GATE_W-1:0] mag_re;
  logic [GATE_W-1:0] mag_im;
  logic [GATE_W-1:0] limit_inv;
  logic [GATE_W-1:0] gate_carry;

  assign mag_re     = GATE_W'(w_re ^ {WAVE_W{w_re[WAVE_W-1]}});
  assign mag_im     = GATE_W'(w_im ^ {WAVE_W{w_im[WAVE_W-1]}});
  assign limit_inv  = ~GATE_W'(pwr >> VOTE_SHIFT);
  assign gate_carry = ((mag_re & mag_im) | (mag_re & limit_inv) | (mag_im & limit_inv)) << 1;

  logic [ERROR_W-1:0] error_sum_q;
  logic [ERROR_W-1:0] error_carry_q;
  logic [ GATE_W-1:0] gate_sum_q;
  logic [ GATE_W-1:0] gate_carry_q;
  logic               gate_sign_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      error_sum_q   <= rows[ROWS+2*ADDERS-2];
      error_carry_q <= rows[ROWS+2*ADDERS-1];
      gate_sum_q    <= mag_re ^ mag_im ^ limit_inv;
      gate_carry_q  <= gate_carry | GATE_W'(w_re[WAVE_W-1]);
      gate_sign_q   <= w_im[WAVE_W-1];
    end
  end

  // LOW HALVES
  logic [ERROR_LO:0] error_low;
  logic [ GATE_LO:0] gate_low;

  assign error_low = (ERROR_LO + 1)'(error_sum_q[ERROR_LO-1:0]) +
      (ERROR_LO + 1)'(error_carry_q[ERROR_LO-1:0]);
  assign gate_low = (GATE_LO + 1)'(gate_sum_q[GATE_LO-1:0]) +
      (GATE_LO + 1)'(gate_carry_q[GATE_LO-1:0]) + (GATE_LO + 1)'(gate_sign_q);

  logic [ERROR_HI-1:0] error_sum_hi_q;
  logic [ERROR_HI-1:0] error_carry_hi_q;
  logic                error_cin_q;
  logic                error_low_zero_q;
  logic [ GATE_HI-1:0] gate_sum_hi_q;
  logic [ GATE_HI-1:0] gate_carry_hi_q;
  logic                gate_cin_q;
  logic                gate_low_ones_q;

  always_ff @(posedge clk) begin
    if (enable) begin
      error_sum_hi_q   <= error_sum_q[ERROR_W-1:ERROR_LO];
      error_carry_hi_q <= error_carry_q[ERROR_W-1:ERROR_LO];
      error_cin_q      <= error_low[ERROR_LO];
      error_low_zero_q <= error_low[ERROR_LO-1:0] == '0;
      gate_sum_hi_q    <= gate_sum_q[GATE_W-1:GATE_LO];
      gate_carry_hi_q  <= gate_carry_q[GATE_W-1:GATE_LO];
      gate_cin_q       <= gate_low[GATE_LO];
      gate_low_ones_q  <= &gate_low[GATE_LO-1:0];
    end
  end

  // HIGH HALVES AND VOTE
  logic [ERROR_HI-1:0] error_high;
  logic [ GATE_HI-1:0] gate_high;
  logic                negative;
  logic                zero;
  logic                quiet;  // wave too small to vote

  assign error_high = error_sum_hi_q + error_carry_hi_q + ERROR_HI'(error_cin_q);
  assign gate_high = gate_sum_hi_q + gate_carry_hi_q + GATE_HI'(gate_cin_q);
  assign negative = error_high[ERROR_HI-1];
  assign zero = error_low_zero_q && error_high == '0;

  // The gate sum is one below the difference, so quiet means a sum of -2 or less.
  assign quiet = gate_high[GATE_HI-1] && !(gate_low_ones_q && &gate_high);

  always_ff @(posedge clk) begin
    if (enable) begin
      vote_up   <= !quiet && negative;
      vote_down <= !quiet && !negative && !zero;
    end
  end

endmodule

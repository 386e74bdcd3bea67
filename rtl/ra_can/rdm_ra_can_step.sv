// Timing and offset steps of an iteration from its error, power and phase slope.
module rdm_ra_can_step
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ESTIMATES, held still from start until done
    input logic                    start,
    input logic        [      2:0] seg_shift,  // log2 of the segment length
    input logic        [LAG_W-1:0] slope_lag,  // log2 D
    input logic signed [EST_W-1:0] err,
    input logic signed [EST_W-1:0] power,
    input logic signed [EST_W-1:0] slope_re,
    input logic signed [EST_W-1:0] slope_im,

    // STEPS
    output logic                     busy,
    output logic                     done,
    output logic signed [  DT_W-1:0] time_step,
    output logic signed [FREQ_W-1:0] freq_step
);

  localparam int unsigned NUM_W = EST_W + 15;
  localparam int unsigned DEN_W = EST_W + 9;
  localparam int unsigned QUO_W = 5;
  localparam int unsigned DIV_SLICES = 3;  // cycles a quotient bit
  localparam int unsigned MAG_SLICE_W = 14;  // slices of the magnitudes and their compare
  localparam int unsigned MAG_SLICES = (EST_W + MAG_SLICE_W) / MAG_SLICE_W;
  localparam int unsigned NUM_SLICE_W = 19;
  localparam int unsigned NUM_SLICES = (NUM_W + NUM_SLICE_W - 1) / NUM_SLICE_W;
  localparam int unsigned SCALE_PART_W = 14;  // |err| is scaled in parts of 14 bits
  localparam int unsigned SCALE_PARTS = 3;
  localparam int unsigned SCALE_PROD_W = SCALE_PART_W + 14;  // a part times 2·EL_SCALE
  localparam int unsigned SETTLE = MAG_SLICES + NUM_SLICES + 1;
  localparam int unsigned SETTLE_W = 4;

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_SETTLE,
    STEP_SCALE,
    STEP_SHIFT,
    STEP_START,
    STEP_WAIT
  } step_state_e;

  step_state_e                state;
  logic        [SETTLE_W-1:0] settle_count;

  // TIMING STEP
  // The estimates hold still from start on, and every sum below is final SETTLE cycles later:
  // |err| takes MAG_SLICES cycles, its scaled parts one and the numerator NUM_SLICES.
  logic                                err_sign;
  logic [                   EST_W-1:0] err_mag;
  logic [SCALE_PARTS*SCALE_PART_W-1:0] err_mag_wide;
  logic [            SCALE_PROD_W-1:0] err_part     [  SCALE_PARTS];
  logic [                   NUM_W-1:0] num_word     [SCALE_PARTS+1];
  logic [                   NUM_W-1:0] row_sum;
  logic [                   NUM_W-1:0] row_carry;
  logic [                   NUM_W-1:0] num_sum;
  logic [                   NUM_W-1:0] num_carry;
  logic [                   NUM_W-1:0] numerator;
  logic [                   NUM_W-1:0] div_num;
  logic [                   DEN_W-1:0] div_den;
  logic                                div_start;
  logic                                div_done;
  logic [                   QUO_W-1:0] div_quotient;
  logic                                err_negative;
  logic                                power_zero;

  assign err_sign = err[EST_W-1];

  rdm_ra_can_add #(
      .WIDTH  (EST_W),
      .SLICE_W(MAG_SLICE_W)
  ) u_err_mag (
      .clk     (clk),
      .a       (err ^ {EST_W{err_sign}}),
      .b       ('0),
      .carry_in(err_sign),
      .sum     (err_mag)
  );

  assign err_mag_wide = (SCALE_PARTS * SCALE_PART_W)'(err_mag);

  always_ff @(posedge clk) begin
    for (int p = 0; p < SCALE_PARTS; p++) begin
      err_part[p] <= SCALE_PROD_W'(err_mag_wide[p*SCALE_PART_W+:SCALE_PART_W]) *
          SCALE_PROD_W'(2 * EL_SCALE);
    end
  end

  // 2·|err|·EL_SCALE + 256·pw, brought to two words by two rows of full adders
  always_comb begin
    for (int p = 0; p < SCALE_PARTS; p++) num_word[p] = NUM_W'(err_part[p]) << (p * SCALE_PART_W);
    num_word[SCALE_PARTS] = NUM_W'(power) << 8;
    row_sum = num_word[0] ^ num_word[1] ^ num_word[2];
    row_carry = ((num_word[0] & num_word[1]) | (num_word[0] & num_word[2]) |
                 (num_word[1] & num_word[2])) << 1;
    num_sum = row_sum ^ row_carry ^ num_word[3];
    num_carry = ((row_sum & row_carry) | (row_sum & num_word[3]) | (row_carry & num_word[3])) << 1;
  end

  rdm_ra_can_add #(
      .WIDTH  (NUM_W),
      .SLICE_W(NUM_SLICE_W)
  ) u_numerator (
      .clk     (clk),
      .a       (num_sum),
      .b       (num_carry),
      .carry_in(1'b0),
      .sum     (numerator)
  );

  rdm_ra_can_div #(
      .NUM_W (NUM_W),
      .DEN_W (DEN_W),
      .QUO_W (QUO_W),
      .SLICES(DIV_SLICES)
  ) u_time_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_num),
      .denominator(div_den),
      .done       (div_done),
      .quotient   (div_quotient)
  );

  // OFFSET STEP
  logic                       re_sign;
  logic                       im_sign;
  logic        [   EST_W-1:0] mag_re;
  logic        [   EST_W-1:0] mag_im;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [     EST_W:0] order;  // only the sign of |Im P| - |Re P| is taken
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [   EST_W-1:0] slope_max;
  logic        [         5:0] slope_shift;
  logic signed [VEC_XY_W-1:0] slope_x;
  logic signed [VEC_XY_W-1:0] slope_y;
  logic                       slope_zero;
  logic                       cordic_start;
  logic                       cordic_done;
  logic signed [VEC_XY_W-1:0] cordic_x_in;
  logic signed [VEC_XY_W-1:0] cordic_y_in;
  logic signed [ ANGLE_W-1:0] cordic_z_in;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [VEC_XY_W-1:0] cordic_x_out;  // the angle is all that is taken
  logic signed [VEC_XY_W-1:0] cordic_y_out;
  logic signed [ ANGLE_W-1:0] cordic_z_out;  // modulo a turn
  logic signed [    TURN_W:0] freq_rounded;  // at most 2^12, so its low 16 bits are kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [  TURN_W-1:0] theta;
  logic        [         3:0] freq_shift;
  logic                       time_ready;
  logic                       freq_ready;

  assign re_sign = slope_re[EST_W-1];
  assign im_sign = slope_im[EST_W-1];

  rdm_ra_can_add #(
      .WIDTH  (EST_W),
      .SLICE_W(MAG_SLICE_W)
  ) u_mag_re (
      .clk     (clk),
      .a       (slope_re ^ {EST_W{re_sign}}),
      .b       ('0),
      .carry_in(re_sign),
      .sum     (mag_re)
  );

  rdm_ra_can_add #(
      .WIDTH  (EST_W),
      .SLICE_W(MAG_SLICE_W)
  ) u_mag_im (
      .clk     (clk),
      .a       (slope_im ^ {EST_W{im_sign}}),
      .b       ('0),
      .carry_in(im_sign),
      .sum     (mag_im)
  );

  rdm_ra_can_add #(
      .WIDTH  (EST_W + 1),
      .SLICE_W(MAG_SLICE_W)
  ) u_order (
      .clk     (clk),
      .a       ({1'b0, mag_im}),
      .b       (~{1'b0, mag_re}),
      .carry_in(1'b1),
      .sum     (order)
  );

  always_ff @(posedge clk) slope_max <= order[EST_W] ? mag_re : mag_im;

  // sh = max(0, bitlen(mx) - 20)
  function automatic logic [5:0] pre_shift(logic [EST_W-1:0] value);
    logic [5:0] length;
    length = '0;
    for (int unsigned b = 0; b < EST_W; b++) if (value[b]) length = 6'(b + 1);
    return length > 6'(VEC_PRESHIFT) ? length - 6'(VEC_PRESHIFT) : 6'd0;
  endfunction

  rdm_ddet_cordic #(
      .XY_W(VEC_XY_W),
      .Z_W (ANGLE_W)
  ) u_slope_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .vectoring(1'b1),
      .x_in     (cordic_x_in),
      .y_in     (cordic_y_in),
      .z_in     (cordic_z_in),
      .done     (cordic_done),
      .x_out    (cordic_x_out),
      .y_out    (cordic_y_out),
      .z_out    (cordic_z_out)
  );

  assign theta = cordic_z_out[TURN_W-1:0];
  assign freq_shift = 4'd6 + 4'(seg_shift) + 4'(slope_lag);
  assign freq_rounded = ((TURN_W + 1)'(theta) + ((TURN_W + 1)'(1) << (freq_shift - 4'd1))) >>>
      freq_shift;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= STEP_IDLE;
      done         <= 1'b0;
      div_start    <= 1'b0;
      cordic_start <= 1'b0;
      time_ready   <= 1'b0;
      freq_ready   <= 1'b0;
      settle_count <= '0;
    end else begin
      done         <= 1'b0;
      div_start    <= 1'b0;
      cordic_start <= 1'b0;
      case (state)
        STEP_IDLE: begin
          settle_count <= '0;
          if (start) state <= STEP_SETTLE;
        end
        STEP_SETTLE: begin
          settle_count <= settle_count + SETTLE_W'(1);
          if (settle_count == SETTLE_W'(SETTLE - 1)) state <= STEP_SCALE;
        end
        STEP_SCALE: state <= STEP_SHIFT;
        STEP_SHIFT: state <= STEP_START;
        STEP_START: begin
          div_start    <= !power_zero;
          cordic_start <= !slope_zero;
          time_ready   <= power_zero;
          freq_ready   <= slope_zero;
          state        <= STEP_WAIT;
        end
        default: begin
          if (div_done) time_ready <= 1'b1;
          if (cordic_done) freq_ready <= 1'b1;
          if (time_ready && freq_ready) begin
            done       <= 1'b1;
            time_ready <= 1'b0;
            freq_ready <= 1'b0;
            state      <= STEP_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      STEP_SCALE: begin
        err_negative <= err_sign;
        power_zero   <= power == '0;
        div_num      <= numerator;
        div_den      <= DEN_W'(power) << 9;
        slope_zero   <= slope_re == '0 && slope_im == '0;
        slope_shift  <= pre_shift(slope_max);
      end
      STEP_SHIFT: begin
        slope_x <= VEC_XY_W'(slope_re >>> slope_shift);
        slope_y <= VEC_XY_W'(slope_im >>> slope_shift);
      end
      STEP_START: begin
        if (slope_x < 0) begin
          cordic_x_in <= (-slope_x) <<< 2;
          cordic_y_in <= (-slope_y) <<< 2;
          cordic_z_in <= ANGLE_W'(1 << 21);
        end else begin
          cordic_x_in <= slope_x <<< 2;
          cordic_y_in <= slope_y <<< 2;
          cordic_z_in <= '0;
        end
      end
      default: ;
    endcase
  end

  // RESULTS
  logic [QUO_W-1:0] steps;

  assign steps = div_quotient > QUO_W'(DT_MAX) ? QUO_W'(DT_MAX) : div_quotient;

  always_ff @(posedge clk) begin
    if (state == STEP_WAIT && time_ready && freq_ready) begin
      if (power_zero) time_step <= '0;
      else time_step <= err_negative ? -DT_W'(steps) : DT_W'(steps);
      freq_step <= slope_zero ? '0 : FREQ_W'(freq_rounded);
    end
  end

  assign busy = state != STEP_IDLE;

endmodule

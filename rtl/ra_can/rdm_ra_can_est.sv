// Segment sums of the front end's symbols, timing and offset steps, and the segment gains.
module rdm_ra_can_est
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PASS
    input logic              pass_start,
    input pass_e             pass_kind,
    input logic  [      2:0] seg_shift,   // 3 in an iteration, s in a gain pass
    input logic  [LAG_W-1:0] slope_lag,   // log2 D of an iteration
    input logic  [ RC_W-1:0] payload_len,

    // SYMBOLS
    input logic                          sym_valid,
    input logic        [  SYM_CNT_W-1:0] sym_index,  // payload symbol
    input logic signed [       FE_W-1:0] sym_i,
    input logic signed [       FE_W-1:0] sym_q,
    input logic        [PHASE_IDX_W-1:0] sym_phase,  // a_k of the symbol

    // COMMANDS
    input  logic update_start,  // after the late pass of an iteration
    input  logic gains_start,   // after a gain pass
    output logic busy,
    output logic update_done,
    output logic gains_done,

    // RESULTS
    output logic signed [DT_W-1:0] time_step,
    output logic signed [FREQ_W-1:0] freq_step,
    output logic signed [GAIN_W-1:0] gain_re[SEG_COUNT],
    output logic signed [GAIN_W-1:0] gain_im[SEG_COUNT],
    output logic [SEG_IDX_W-1:0] gain_last,  // J - 1
    output logic [RC_W:0] last_len,  // symbols of the last gain segment
    output logic [RECIP_W-1:0] pair_recip  // RECIP(D) of the last pair of centres
);

  localparam int unsigned PROD_W = SUM_W + MEAN_W;
  localparam int unsigned NUM_W = EST_W + 15;
  localparam int unsigned NUM_HALF = NUM_W / 2;
  localparam int unsigned DEN_W = EST_W + 9;
  localparam int unsigned QUO_W = 5;
  localparam int unsigned UNITY = 16;  // RECIP numerator 2^16

  typedef enum logic [2:0] {
    SEP_IDLE,
    SEP_POWER,
    SEP_SLOPE_RE,
    SEP_SLOPE_IM,
    SEP_ERROR,
    SEP_DONE
  } sep_state_e;

  typedef enum logic [3:0] {
    CMD_IDLE,
    CMD_UPDATE_SCALE,
    CMD_UPDATE_START,
    CMD_UPDATE_WAIT,
    CMD_GAIN_LAST,
    CMD_GAIN_PAIR,
    CMD_GAIN_WAIT,
    CMD_GAIN_MULTIPLY,
    CMD_GAIN_WRITE
  } cmd_state_e;

  pass_e             kind;
  logic  [      2:0] shift;
  logic  [LAG_W-1:0] lag;
  logic  [ RC_W-1:0] last_index;
  logic  [SUM_W-1:0] seg_mask;

  // ROTATION BY -a_k
  logic                          e0_valid;
  logic        [  SYM_CNT_W-1:0] e0_index;
  logic signed [       FE_W-1:0] e0_i;
  logic signed [       FE_W-1:0] e0_q;
  logic        [PHASE_IDX_W-1:0] e0_turn;
  logic signed [       FE_W+1:0] e0_diff;
  logic signed [       FE_W+1:0] e0_sum;
  logic                          e1_valid;
  logic        [  SYM_CNT_W-1:0] e1_index;
  logic                          e1_odd;
  logic        [            1:0] e1_quarter;
  logic signed [      FE_W+16:0] e1_x;
  logic signed [      FE_W+16:0] e1_y;
  logic signed [        Z_W-1:0] e2_x;
  logic signed [        Z_W-1:0] e2_y;
  logic signed [        Z_W-1:0] z_re;
  logic signed [        Z_W-1:0] z_im;
  logic                          e2_valid;
  logic        [  SYM_CNT_W-1:0] e2_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e0_valid <= 1'b0;
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
    end else begin
      e0_valid <= sym_valid;
      e1_valid <= e0_valid;
      e2_valid <= e1_valid;
    end
  end

  always_ff @(posedge clk) begin
    e0_index <= sym_index;
    e0_i     <= sym_i;
    e0_q     <= sym_q;
    e0_diff  <= (FE_W + 2)'(sym_i) - (FE_W + 2)'(sym_q);
    e0_sum   <= (FE_W + 2)'(sym_i) + (FE_W + 2)'(sym_q);
    e0_turn  <= PHASE_IDX_W'(0) - sym_phase;

    e1_index   <= e0_index;
    e1_odd     <= e0_turn[0];
    e1_quarter <= e0_turn[2:1];
    if (e0_turn[0]) begin
      e1_x <= e0_diff * $signed((FE_W + 17)'(ROT45));
      e1_y <= e0_sum * $signed((FE_W + 17)'(ROT45));
    end else begin
      e1_x <= (FE_W + 17)'(e0_i);
      e1_y <= (FE_W + 17)'(e0_q);
    end

    e2_index <= e1_index;
    case (e1_quarter)
      2'd0: begin
        e2_x <= z_re;
        e2_y <= z_im;
      end
      2'd1: begin
        e2_x <= -z_im;
        e2_y <= z_re;
      end
      2'd2: begin
        e2_x <= -z_re;
        e2_y <= -z_im;
      end
      default: begin
        e2_x <= z_im;
        e2_y <= -z_re;
      end
    endcase
  end

  always_comb begin
    if (e1_odd) begin
      z_re = Z_W'((e1_x + (FE_W + 17)'(1 << 14)) >>> 15);
      z_im = Z_W'((e1_y + (FE_W + 17)'(1 << 14)) >>> 15);
    end else begin
      z_re = Z_W'(e1_x);
      z_im = Z_W'(e1_y);
    end
  end

  // SEGMENT SUMS
  logic signed [    SUM_W-1:0] acc_re;
  logic signed [    SUM_W-1:0] acc_im;
  logic signed [    SUM_W-1:0] acc_next_re;
  logic signed [    SUM_W-1:0] acc_next_im;
  logic                        seg_first;
  logic                        seg_end;
  logic                        seg_pending;
  logic signed [    SUM_W-1:0] seg_re;
  logic signed [    SUM_W-1:0] seg_im;
  logic        [SEG_IDX_W-1:0] seg_index;
  logic                        seg_whole;
  logic signed [    SUM_W-1:0] rounding;
  logic signed [   MEAN_W-1:0] mean_re;  // registered with the segment sum, for timing
  logic signed [   MEAN_W-1:0] mean_im;

  assign rounding = (SUM_W'(1) << shift) >>> 1;
  assign seg_first = (SUM_W'(e2_index) & seg_mask) == '0;
  assign seg_end = ((SUM_W'(e2_index) & seg_mask) == seg_mask) || (RC_W'(e2_index) == last_index);
  assign acc_next_re = seg_first ? SUM_W'(e2_x) : acc_re + SUM_W'(e2_x);
  assign acc_next_im = seg_first ? SUM_W'(e2_y) : acc_im + SUM_W'(e2_y);

  always_ff @(posedge clk) begin
    if (pass_start) begin
      kind       <= pass_kind;
      shift      <= seg_shift;
      lag        <= slope_lag;
      last_index <= payload_len - RC_W'(1);
      seg_mask   <= (SUM_W'(1) << seg_shift) - SUM_W'(1);
    end
    if (e2_valid) begin
      acc_re <= acc_next_re;
      acc_im <= acc_next_im;
      if (seg_end) begin
        seg_re    <= acc_next_re;
        seg_im    <= acc_next_im;
        mean_re   <= MEAN_W'((acc_next_re + rounding) >>> shift);
        mean_im   <= MEAN_W'((acc_next_im + rounding) >>> shift);
        seg_index <= SEG_IDX_W'(e2_index >> shift);
        seg_whole <= (SUM_W'(e2_index) & seg_mask) == seg_mask;
      end
    end
  end

  // SEGMENT END
  sep_state_e                  sep_state;
  sep_state_e                  sep_from;
  logic signed [    SUM_W-1:0] mem_re    [SEG_COUNT];
  logic signed [    SUM_W-1:0] mem_im    [SEG_COUNT];
  logic signed [   MEAN_W-1:0] cur_re;
  logic signed [   MEAN_W-1:0] cur_im;
  logic        [SEG_IDX_W-1:0] lag_index;
  logic signed [   MEAN_W-1:0] lag_re;
  logic signed [   MEAN_W-1:0] lag_im;
  logic                        lag_valid;
  logic signed [    SUM_W-1:0] mul_a0;
  logic signed [   MEAN_W-1:0] mul_b0;
  logic signed [    SUM_W-1:0] mul_a1;
  logic signed [   MEAN_W-1:0] mul_b1;
  logic signed [   PROD_W-1:0] prod0;
  logic signed [   PROD_W-1:0] prod1;
  logic signed [    EST_W-1:0] prod_sum;
  logic signed [    EST_W-1:0] prod_diff;
  logic signed [    EST_W-1:0] err;
  logic signed [    EST_W-1:0] power;
  logic signed [    EST_W-1:0] slope_re;
  logic signed [    EST_W-1:0] slope_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_pending <= 1'b0;
      sep_state   <= SEP_IDLE;
      sep_from    <= SEP_IDLE;
    end else begin
      sep_from <= sep_state;
      if (e2_valid && seg_end) seg_pending <= 1'b1;
      else if (sep_state == SEP_IDLE && seg_pending) seg_pending <= 1'b0;
      case (sep_state)
        SEP_IDLE: begin
          if (seg_pending) begin
            if (kind == PASS_GAIN || !seg_whole) sep_state <= SEP_DONE;
            else if (kind == PASS_PROMPT) sep_state <= SEP_POWER;
            else sep_state <= SEP_ERROR;
          end
        end
        SEP_POWER:    sep_state <= SEP_SLOPE_RE;
        SEP_SLOPE_RE: sep_state <= SEP_SLOPE_IM;
        SEP_SLOPE_IM: sep_state <= SEP_DONE;
        SEP_ERROR:    sep_state <= SEP_DONE;
        default:      sep_state <= SEP_IDLE;
      endcase
    end
  end

  // one multiplier pair, products registered
  always_ff @(posedge clk) begin
    prod0     <= mul_a0 * mul_b0;
    prod1     <= mul_a1 * mul_b1;
    prod_sum  <= EST_W'(prod0) + EST_W'(prod1);
    prod_diff <= EST_W'(prod0) - EST_W'(prod1);
  end

  // segment D back
  assign lag_index = seg_index - (SEG_IDX_W'(1) << lag);

  cmd_state_e                 cmd_state;
  logic       [SEG_IDX_W-1:0] gain_index;
  logic       [  RECIP_W-1:0] last_recip;
  logic       [  RECIP_W-1:0] gain_recip;

  always_comb begin
    mul_a0 = SUM_W'(mean_re);
    mul_b0 = mean_re;
    mul_a1 = SUM_W'(mean_im);
    mul_b1 = mean_im;
    case (sep_state)
      SEP_POWER: begin
        mul_a0 = SUM_W'(cur_re);
        mul_b0 = lag_re;
        mul_a1 = SUM_W'(cur_im);
        mul_b1 = lag_im;
      end
      SEP_SLOPE_RE: begin
        mul_a0 = SUM_W'(cur_im);
        mul_b0 = lag_re;
        mul_a1 = SUM_W'(cur_re);
        mul_b1 = lag_im;
      end
      default: begin
        if (kind == PASS_EARLY || kind == PASS_LATE) begin
          mul_a0 = mem_re[seg_index];
          mul_a1 = mem_im[seg_index];
        end
      end
    endcase
    if (cmd_state == CMD_GAIN_MULTIPLY) begin
      mul_a0 = mem_re[gain_index];
      mul_b0 = MEAN_W'(gain_recip);
      mul_a1 = mem_im[gain_index];
      mul_b1 = MEAN_W'(gain_recip);
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start && pass_kind == PASS_PROMPT) begin
      err      <= '0;
      power    <= '0;
      slope_re <= '0;
      slope_im <= '0;
    end
    case (sep_state)
      SEP_IDLE: begin
        if (seg_pending) begin
          cur_re    <= mean_re;
          cur_im    <= mean_im;
          lag_re    <= MEAN_W'(mem_re[lag_index]);
          lag_im    <= MEAN_W'(mem_im[lag_index]);
          lag_valid <= seg_index >= (SEG_IDX_W'(1) << lag);
          if (kind == PASS_GAIN) begin
            mem_re[seg_index] <= seg_re;
            mem_im[seg_index] <= seg_im;
          end else if (kind == PASS_PROMPT && seg_whole) begin
            mem_re[seg_index] <= SUM_W'(mean_re);
            mem_im[seg_index] <= SUM_W'(mean_im);
          end
        end
      end
      default: ;
    endcase

    // Each sum is added one state after its products, a cycle after the sum of the pair is
    // registered, for timing. The last one lands in SEP_DONE, so busy falls as before.
    case (sep_state)
      SEP_SLOPE_RE: power <= power + prod_sum;
      SEP_SLOPE_IM: if (lag_valid) slope_re <= slope_re + prod_sum;
      SEP_DONE: begin
        if (sep_from == SEP_SLOPE_IM && lag_valid) slope_im <= slope_im + prod_diff;
        if (sep_from == SEP_ERROR) begin
          if (kind == PASS_LATE) err <= err + prod_sum;
          else err <= err - prod_sum;
        end
      end
      default: ;
    endcase
    if (cmd_state == CMD_GAIN_WRITE) begin
      mem_re[gain_index] <= SUM_W'(GAIN_W'((prod0 + PROD_W'(1 << 11)) >>> 12));
      mem_im[gain_index] <= SUM_W'(GAIN_W'((prod1 + PROD_W'(1 << 11)) >>> 12));
    end
  end

  // TIMING STEP
  logic [ EST_W-1:0] err_mag;
  logic [ NUM_W-1:0] err_scaled;
  logic [ NUM_W-1:0] power_scaled;
  logic [NUM_HALF:0] num_low;  // low half and its carry
  logic [ NUM_W-1:0] div_num;
  logic [ DEN_W-1:0] div_den;
  logic              div_start;
  logic              div_done;
  logic [ QUO_W-1:0] div_quotient;
  logic              err_negative;
  logic              power_zero;

  // The numerator is summed in halves over CMD_UPDATE_SCALE and CMD_UPDATE_START, for timing. The
  // divider takes it a cycle after CMD_UPDATE_START.
  assign power_scaled = NUM_W'(power) << 8;

  // The scaled error runs two registers behind err, for timing. err is last written in SEP_DONE,
  // and update_start waits for busy to fall after it, so the scaled error is ready by
  // CMD_UPDATE_SCALE.
  always_ff @(posedge clk) begin
    err_mag    <= err[EST_W-1] ? EST_W'(-err) : EST_W'(err);
    err_scaled <= NUM_W'(err_mag) * NUM_W'(2 * EL_SCALE);
  end

  rdm_ra_can_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W),
      .QUO_W(QUO_W)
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
  logic        [         5:0] slope_shift;
  logic        [   EST_W-1:0] slope_peak;
  logic        [   EST_W-1:0] slope_max;
  logic signed [   EST_W-1:0] slope_x;
  logic signed [   EST_W-1:0] slope_y;
  logic                       slope_zero;
  logic                       cordic_start;
  logic                       cordic_done;
  logic signed [VEC_XY_W-1:0] cordic_x_in;
  logic signed [VEC_XY_W-1:0] cordic_y_in;
  logic signed [ ANGLE_W-1:0] cordic_z_in;
  logic signed [VEC_XY_W-1:0] cordic_x_out;
  logic signed [VEC_XY_W-1:0] cordic_y_out;
  logic signed [ ANGLE_W-1:0] cordic_z_out;
  logic signed [  TURN_W-1:0] theta;
  logic        [         3:0] freq_shift;
  logic signed [    TURN_W:0] freq_rounded;
  logic                       time_ready;
  logic                       freq_ready;

  always_comb begin
    logic [EST_W-1:0] mag_re;
    logic [EST_W-1:0] mag_im;
    mag_re     = slope_re[EST_W-1] ? EST_W'(-slope_re) : EST_W'(slope_re);
    mag_im     = slope_im[EST_W-1] ? EST_W'(-slope_im) : EST_W'(slope_im);
    slope_peak = mag_re > mag_im ? mag_re : mag_im;
  end

  // Registered for timing. The slopes are final after the prompt pass, two passes before the
  // update reads slope_max.
  always_ff @(posedge clk) slope_max <= slope_peak;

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

  assign slope_x = slope_re >>> slope_shift;
  assign slope_y = slope_im >>> slope_shift;
  assign theta = cordic_z_out[TURN_W-1:0];
  assign freq_shift = 4'd6 + 4'(shift) + 4'(lag);
  assign freq_rounded = ((TURN_W + 1)'(theta) + ((TURN_W + 1)'(1) << (freq_shift - 4'd1))) >>>
      freq_shift;

  // GAIN RECIPROCALS
  logic               recip_start;
  logic               recip_done;
  logic [     RC_W:0] recip_den;
  logic [RECIP_W-1:0] recip_quotient;

  rdm_ra_can_div #(
      .NUM_W(RECIP_W),
      .DEN_W(RC_W + 1),
      .QUO_W(RECIP_W)
  ) u_recip_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (recip_start),
      .numerator  (RECIP_W'(1 << UNITY)),
      .denominator(recip_den),
      .done       (recip_done),
      .quotient   (recip_quotient)
  );

  always_comb begin
    if (gain_index == gain_last) gain_recip = last_recip;
    else gain_recip = RECIP_W'(1 << UNITY) >> shift;
  end

  // COMMANDS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_state    <= CMD_IDLE;
      update_done  <= 1'b0;
      gains_done   <= 1'b0;
      div_start    <= 1'b0;
      cordic_start <= 1'b0;
      recip_start  <= 1'b0;
      time_ready   <= 1'b0;
      freq_ready   <= 1'b0;
    end else begin
      update_done  <= 1'b0;
      gains_done   <= 1'b0;
      div_start    <= 1'b0;
      cordic_start <= 1'b0;
      recip_start  <= 1'b0;
      case (cmd_state)
        CMD_IDLE: begin
          if (update_start) cmd_state <= CMD_UPDATE_SCALE;
          else if (gains_start) cmd_state <= CMD_GAIN_LAST;
        end
        CMD_UPDATE_SCALE: cmd_state <= CMD_UPDATE_START;
        CMD_UPDATE_START: begin
          div_start    <= !power_zero;
          cordic_start <= !slope_zero;
          time_ready   <= power_zero;
          freq_ready   <= slope_zero;
          cmd_state    <= CMD_UPDATE_WAIT;
        end
        CMD_UPDATE_WAIT: begin
          if (div_done) time_ready <= 1'b1;
          if (cordic_done) freq_ready <= 1'b1;
          if (time_ready && freq_ready) begin
            update_done <= 1'b1;
            time_ready  <= 1'b0;
            freq_ready  <= 1'b0;
            cmd_state   <= CMD_IDLE;
          end
        end
        CMD_GAIN_LAST: begin
          recip_start <= 1'b1;
          cmd_state   <= CMD_GAIN_PAIR;
        end
        CMD_GAIN_PAIR: begin
          if (recip_done) begin
            recip_start <= gain_last != '0;
            cmd_state   <= gain_last != '0 ? CMD_GAIN_WAIT : CMD_GAIN_MULTIPLY;
          end
        end
        CMD_GAIN_WAIT: if (recip_done) cmd_state <= CMD_GAIN_MULTIPLY;
        CMD_GAIN_MULTIPLY: cmd_state <= CMD_GAIN_WRITE;
        default: begin
          if (gain_index == gain_last) begin
            gains_done <= 1'b1;
            cmd_state  <= CMD_IDLE;
          end else begin
            cmd_state <= CMD_GAIN_MULTIPLY;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (cmd_state)
      CMD_IDLE: begin
        gain_index <= '0;
        last_len   <= (RC_W + 1)'(last_index & RC_W'(seg_mask)) + (RC_W + 1)'(1);
        gain_last  <= SEG_IDX_W'(last_index >> shift);
      end
      CMD_UPDATE_SCALE: begin
        err_negative <= err[EST_W-1];
        power_zero <= power == '0;
        num_low      <= (NUM_HALF + 1)'(err_scaled[NUM_HALF-1:0]) +
            (NUM_HALF + 1)'(power_scaled[NUM_HALF-1:0]);
        div_den <= DEN_W'(power) << 9;
        slope_zero <= slope_re == '0 && slope_im == '0;
        slope_shift <= pre_shift(slope_max);
      end
      CMD_UPDATE_START: begin
        div_num <= {
          err_scaled[NUM_W-1:NUM_HALF] + power_scaled[NUM_W-1:NUM_HALF] +
              (NUM_W - NUM_HALF)'(num_low[NUM_HALF]),
          num_low[NUM_HALF-1:0]
        };
        if (slope_x < 0) begin
          cordic_x_in <= VEC_XY_W'(-slope_x) <<< 2;
          cordic_y_in <= VEC_XY_W'(-slope_y) <<< 2;
          cordic_z_in <= ANGLE_W'(1 << 21);
        end else begin
          cordic_x_in <= VEC_XY_W'(slope_x) <<< 2;
          cordic_y_in <= VEC_XY_W'(slope_y) <<< 2;
          cordic_z_in <= '0;
        end
      end
      CMD_GAIN_LAST: recip_den <= last_len;
      CMD_GAIN_PAIR: begin
        if (recip_done) begin
          last_recip <= recip_quotient;
          recip_den  <= last_len + ((RC_W + 1)'(1) << shift);
        end
      end
      CMD_GAIN_WAIT: if (recip_done) pair_recip <= recip_quotient;
      CMD_GAIN_WRITE: gain_index <= gain_index + SEG_IDX_W'(1);
      default: ;
    endcase
  end

  // RESULTS
  logic [QUO_W-1:0] steps;

  assign steps = div_quotient > QUO_W'(DT_MAX) ? QUO_W'(DT_MAX) : div_quotient;

  always_ff @(posedge clk) begin
    if (cmd_state == CMD_UPDATE_WAIT && time_ready && freq_ready) begin
      if (power_zero) time_step <= '0;
      else time_step <= err_negative ? -DT_W'(steps) : DT_W'(steps);
      freq_step <= slope_zero ? '0 : FREQ_W'(freq_rounded);
    end
  end

  for (genvar j = 0; j < SEG_COUNT; j++) begin : g_gain
    assign gain_re[j] = GAIN_W'(mem_re[j]);
    assign gain_im[j] = GAIN_W'(mem_im[j]);
  end

  assign busy = seg_pending || sep_state != SEP_IDLE || cmd_state != CMD_IDLE || e0_valid ||
      e1_valid || e2_valid;

endmodule

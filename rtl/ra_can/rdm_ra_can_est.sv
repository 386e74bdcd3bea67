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

  localparam int unsigned UNITY = 16;  // RECIP numerator 2^16

  typedef enum logic [2:0] {
    SEP_IDLE,
    SEP_POWER,
    SEP_SLOPE_RE,
    SEP_SLOPE_IM,
    SEP_ERROR
  } sep_state_e;

  typedef enum logic [2:0] {
    CMD_IDLE,
    CMD_GAIN_LAST,
    CMD_GAIN_PAIR,
    CMD_GAIN_WAIT,
    CMD_GAIN_ISSUE,
    CMD_GAIN_DRAIN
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

  // A remainder shorter than a gain segment joins the last whole one.
  logic [       RC_W:0] payload_count;
  logic [       RC_W:0] whole_count;
  logic [SEG_IDX_W-1:0] whole_last;
  logic [SEG_IDX_W-1:0] e2_seg;
  logic                 e2_tail;
  logic                 e2_past_tail;
  logic [     RC_W+1:0] tail_start;  // first index of the last segment
  logic [     RC_W+1:0] tail_after;  // where a whole last segment would end

  assign payload_count = (RC_W + 1)'(last_index) + (RC_W + 1)'(1);
  assign whole_count = payload_count >> shift;
  assign whole_last = whole_count == '0 ? '0 : SEG_IDX_W'(whole_count - (RC_W + 1)'(1));
  assign e2_seg = SEG_IDX_W'(e2_index >> shift);

  // The tail bounds are compared as indices, so no shifter lies ahead of the segment sum.
  assign e2_tail = kind == PASS_GAIN && (RC_W + 2)'(e2_index) >= tail_start;
  assign e2_past_tail = kind == PASS_GAIN && (RC_W + 2)'(e2_index) >= tail_after;
  assign rounding = (SUM_W'(1) << shift) >>> 1;
  assign seg_first = (SUM_W'(e2_index) & seg_mask) == '0 && !e2_past_tail;
  assign seg_end = ((SUM_W'(e2_index) & seg_mask) == seg_mask && !e2_tail) ||
      (RC_W'(e2_index) == last_index);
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
        seg_index <= e2_tail ? gain_last : e2_seg;
        seg_whole <= (SUM_W'(e2_index) & seg_mask) == seg_mask;
      end
    end
  end

  // SEGMENT END
  sep_state_e                  sep_state;
  cmd_state_e                  cmd_state;
  logic signed [    SUM_W-1:0] mem_re     [SEG_COUNT];
  logic signed [    SUM_W-1:0] mem_im     [SEG_COUNT];
  logic signed [   MEAN_W-1:0] cur_re;
  logic signed [   MEAN_W-1:0] cur_im;
  logic        [SEG_IDX_W-1:0] lag_index;
  logic signed [   MEAN_W-1:0] lag_re;
  logic signed [   MEAN_W-1:0] lag_im;
  logic                        lag_valid;
  logic        [SEG_IDX_W-1:0] gain_index;
  logic                        gain_imag;
  logic        [  RECIP_W-1:0] last_recip;
  logic        [  RECIP_W-1:0] gain_recip;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seg_pending <= 1'b0;
      sep_state   <= SEP_IDLE;
    end else begin
      if (e2_valid && seg_end) seg_pending <= 1'b1;
      else if (sep_state == SEP_IDLE && seg_pending) seg_pending <= 1'b0;
      case (sep_state)
        SEP_IDLE: begin
          if (seg_pending && seg_whole) begin
            if (kind == PASS_PROMPT) sep_state <= SEP_POWER;
            else if (kind != PASS_GAIN) sep_state <= SEP_ERROR;
          end
        end
        SEP_POWER:    sep_state <= lag_valid ? SEP_SLOPE_RE : SEP_IDLE;
        SEP_SLOPE_RE: sep_state <= SEP_SLOPE_IM;
        default:      sep_state <= SEP_IDLE;
      endcase
    end
  end

  // segment D back
  assign lag_index = seg_index - (SEG_IDX_W'(1) << lag);

  // PRODUCTS
  logic                        mac_issue;
  mac_job_e                    mac_job;
  logic signed [    SUM_W-1:0] gain_sum;
  logic signed [   MEAN_W-1:0] mac_a0;
  logic signed [   MEAN_W-1:0] mac_b0;
  logic signed [   MEAN_W-1:0] mac_a1;
  logic signed [   MEAN_W-1:0] mac_b1;
  logic                        mac_busy;
  logic signed [    EST_W-1:0] err;
  logic signed [    EST_W-1:0] power;
  logic signed [    EST_W-1:0] slope_re;
  logic signed [    EST_W-1:0] slope_im;
  logic                        mac_gain_valid;
  logic                        mac_gain_imag;
  logic        [SEG_IDX_W-1:0] mac_gain_index;
  logic signed [   GAIN_W-1:0] mac_gain;

  assign gain_sum = gain_imag ? mem_im[gain_index] : mem_re[gain_index];

  always_comb begin
    mac_issue = 1'b1;
    mac_job   = MAC_POWER;
    mac_a0    = cur_re;
    mac_b0    = cur_re;
    mac_a1    = cur_im;
    mac_b1    = cur_im;
    case (sep_state)
      SEP_POWER: ;
      SEP_SLOPE_RE: begin
        mac_job = MAC_SLOPE_RE;
        mac_b0  = lag_re;
        mac_b1  = lag_im;
      end
      SEP_SLOPE_IM: begin
        mac_job = MAC_SLOPE_IM;
        mac_a0  = cur_im;
        mac_b0  = lag_re;
        mac_a1  = cur_re;
        mac_b1  = lag_im;
      end
      SEP_ERROR: begin
        mac_job = kind == PASS_LATE ? MAC_ERR_LATE : MAC_ERR_EARLY;
        mac_a0  = MEAN_W'(mem_re[seg_index]);
        mac_a1  = MEAN_W'(mem_im[seg_index]);
      end
      default: begin
        mac_issue = cmd_state == CMD_GAIN_ISSUE;
        mac_job   = gain_imag ? MAC_GAIN_IM : MAC_GAIN_RE;
        mac_a0    = MEAN_W'({1'b0, gain_sum[GAIN_SPLIT-1:0]});
        mac_b0    = MEAN_W'(gain_recip);
        mac_a1    = MEAN_W'($signed(gain_sum[SUM_W-1:GAIN_SPLIT]));
        mac_b1    = MEAN_W'(gain_recip);
      end
    endcase
  end

  rdm_ra_can_mac u_mac (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (pass_start && pass_kind == PASS_PROMPT),
      .issue     (mac_issue),
      .job       (mac_job),
      .index     (gain_index),
      .a0        (mac_a0),
      .b0        (mac_b0),
      .a1        (mac_a1),
      .b1        (mac_b1),
      .busy      (mac_busy),
      .err       (err),
      .power     (power),
      .slope_re  (slope_re),
      .slope_im  (slope_im),
      .gain_valid(mac_gain_valid),
      .gain_imag (mac_gain_imag),
      .gain_index(mac_gain_index),
      .gain      (mac_gain)
  );

  // SEGMENT STORE
  always_ff @(posedge clk) begin
    if (sep_state == SEP_IDLE && seg_pending) begin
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
    if (mac_gain_valid) begin
      if (mac_gain_imag) mem_im[mac_gain_index] <= SUM_W'(mac_gain);
      else mem_re[mac_gain_index] <= SUM_W'(mac_gain);
    end
  end

  // TIMING AND OFFSET STEPS
  logic step_busy;

  rdm_ra_can_step u_step (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (update_start),
      .seg_shift(shift),
      .slope_lag(lag),
      .err      (err),
      .power    (power),
      .slope_re (slope_re),
      .slope_im (slope_im),
      .busy     (step_busy),
      .done     (update_done),
      .time_step(time_step),
      .freq_step(freq_step)
  );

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

  // GAIN COMMAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_state   <= CMD_IDLE;
      gains_done  <= 1'b0;
      recip_start <= 1'b0;
    end else begin
      gains_done  <= 1'b0;
      recip_start <= 1'b0;
      case (cmd_state)
        CMD_IDLE: if (gains_start) cmd_state <= CMD_GAIN_LAST;
        CMD_GAIN_LAST: begin
          recip_start <= 1'b1;
          cmd_state   <= CMD_GAIN_PAIR;
        end
        CMD_GAIN_PAIR: begin
          if (recip_done) begin
            recip_start <= gain_last != '0;
            cmd_state   <= gain_last != '0 ? CMD_GAIN_WAIT : CMD_GAIN_ISSUE;
          end
        end
        CMD_GAIN_WAIT: if (recip_done) cmd_state <= CMD_GAIN_ISSUE;
        CMD_GAIN_ISSUE: if (gain_imag && gain_index == gain_last) cmd_state <= CMD_GAIN_DRAIN;
        default: begin
          if (!mac_busy) begin
            gains_done <= 1'b1;
            cmd_state  <= CMD_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (cmd_state)
      CMD_IDLE: begin
        gain_index <= '0;
        gain_imag  <= 1'b0;
        last_len   <= payload_count - ((RC_W + 1)'(whole_last) << shift);
        gain_last  <= whole_last;
        tail_start <= (RC_W + 2)'(whole_last) << shift;
        tail_after <= ((RC_W + 2)'(whole_last) + (RC_W + 2)'(1)) << shift;
      end
      CMD_GAIN_LAST: recip_den <= last_len;
      CMD_GAIN_PAIR: begin
        if (recip_done) begin
          last_recip <= recip_quotient;
          recip_den  <= last_len + ((RC_W + 1)'(1) << shift);
        end
      end
      CMD_GAIN_WAIT: if (recip_done) pair_recip <= recip_quotient;
      CMD_GAIN_ISSUE: begin
        gain_imag <= !gain_imag;
        if (gain_imag) gain_index <= gain_index + SEG_IDX_W'(1);
      end
      default: ;
    endcase
  end

  for (genvar j = 0; j < SEG_COUNT; j++) begin : g_gain
    assign gain_re[j] = GAIN_W'(mem_re[j]);
    assign gain_im[j] = GAIN_W'(mem_im[j]);
  end

  assign busy = seg_pending || sep_state != SEP_IDLE || cmd_state != CMD_IDLE || e0_valid ||
      e1_valid || e2_valid || mac_busy || step_busy;

endmodule

// Gain track of a copy, interpolated between segment centres and turned by each symbol's phase.
module rdm_ra_can_track
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SETTINGS OF THE COPY
    input logic                        start,
    input logic        [SYM_CNT_W-1:0] sync_len,
    input logic        [SYM_CNT_W-1:0] burst_len,
    input logic        [          2:0] seg,
    input logic signed [   GAIN_W-1:0] gain_re   [SEG_COUNT],
    input logic signed [   GAIN_W-1:0] gain_im   [SEG_COUNT],
    input logic        [SEG_IDX_W-1:0] gain_last,
    input logic        [       RC_W:0] last_len,
    input logic        [  RECIP_W-1:0] pair_recip,

    // PHASE INDEX READ
    output logic [  SYM_IDX_W-1:0] phase_index,
    input  logic [PHASE_IDX_W-1:0] phase,

    // WEIGHTS c_k IN ORDER
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic signed [GAIN_W-1:0] out_re,
    output logic signed [GAIN_W-1:0] out_im
);

  localparam int unsigned DEPTH = 8;
  localparam int unsigned PTR_W = 3;
  localparam int unsigned HALF_W = 10;  // signed half-symbol position
  localparam int unsigned HALF_OFFSET_W = 9;
  localparam int unsigned WEIGHT_W = 17;
  localparam int unsigned WEIGHT_LOW_W = 9;
  localparam int unsigned PROD_W = GAIN_W + 1 + WEIGHT_W + 1;
  localparam int unsigned EIGHTH_W = GAIN_W + 17;

  // CENTRES
  function automatic logic signed [HALF_W-1:0] centre(
      logic [SEG_IDX_W-1:0] index, logic [2:0] seg_shift, logic [SEG_IDX_W-1:0] last,
      logic [RC_W:0] len);
    logic [HALF_W-1:0] size;
    size = index == last ? HALF_W'(len) : HALF_W'(1) << seg_shift;
    return (HALF_W'(index) << (seg_shift + 3'd1)) + size - HALF_W'(1);
  endfunction

  // ISSUE
  logic                        running;
  logic        [SYM_CNT_W-1:0] issue_k;
  logic signed [   HALF_W-1:0] half;
  logic        [SEG_IDX_W-1:0] pair;
  logic        [SEG_IDX_W-1:0] pair_now;
  logic signed [   HALF_W-1:0] first_centre;
  logic signed [   HALF_W-1:0] last_centre;
  logic        [      PTR_W:0] used;
  logic                        issue;
  logic                        pop;
  logic                        hold_first;
  logic                        hold_last;
  logic                        advance;
  logic signed [   HALF_W-1:0] centre_pair;  // centre of pair
  logic signed [   HALF_W-1:0] centre_after;  // centre of pair + 1
  logic signed [   HALF_W-1:0] centre_now;

  // The centres of the pair and the next one are kept in registers and move along with it, so
  // that no shifter sits on the issue path. The segment fields hold still while running.
  assign half = HALF_W'({1'b0, issue_k, 1'b0}) - HALF_W'({1'b0, sync_len, 1'b0});
  assign advance = (pair + SEG_IDX_W'(1) < gain_last) && (half >= centre_after);
  assign pair_now = advance ? pair + SEG_IDX_W'(1) : pair;
  assign centre_now = advance ? centre_after : centre_pair;
  assign hold_first = gain_last == '0 || half <= first_centre;
  assign hold_last = half >= last_centre;
  assign issue = running && (used < (PTR_W + 1)'(DEPTH));
  assign pop = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      running <= start;
      used    <= '0;
    end else begin
      if (issue && issue_k + SYM_CNT_W'(1) == burst_len) running <= 1'b0;
      used <= used + (PTR_W + 1)'(issue) - (PTR_W + 1)'(pop);
    end
  end

  // T1: base segment and offset from its centre
  logic                     t1_valid;
  logic [    SYM_IDX_W-1:0] t1_k;
  logic [    SEG_IDX_W-1:0] t1_base;
  logic [HALF_OFFSET_W-1:0] t1_offset;
  logic [      RECIP_W-1:0] t1_recip;

  always_ff @(posedge clk) begin
    if (start) begin
      issue_k      <= '0;
      pair         <= '0;
      first_centre <= centre('0, seg, gain_last, last_len);
      last_centre  <= centre(gain_last, seg, gain_last, last_len);
      centre_pair  <= centre('0, seg, gain_last, last_len);
      centre_after <= centre(SEG_IDX_W'(1), seg, gain_last, last_len);
    end else if (issue) begin
      issue_k <= issue_k + SYM_CNT_W'(1);
      pair    <= pair_now;
      if (advance) begin
        centre_pair  <= centre_after;
        centre_after <= centre(pair + SEG_IDX_W'(2), seg, gain_last, last_len);
      end
    end
    t1_k <= SYM_IDX_W'(issue_k);
    if (hold_first) begin
      t1_base   <= '0;
      t1_offset <= '0;
    end else if (hold_last) begin
      t1_base   <= gain_last;
      t1_offset <= '0;
    end else begin
      t1_base   <= pair_now;
      t1_offset <= HALF_OFFSET_W'(half - centre_now);
    end
    t1_recip <= (pair_now + SEG_IDX_W'(1) == gain_last) ? pair_recip : RECIP_W'(1 << 15) >> seg;
  end

  // T2: weight and the segment difference
  logic                        t2_valid;
  logic        [SYM_IDX_W-1:0] t2_k;
  logic        [ WEIGHT_W-1:0] t2_weight;
  logic signed [   GAIN_W-1:0] t2_base_re;
  logic signed [   GAIN_W-1:0] t2_base_im;
  logic signed [     GAIN_W:0] t2_diff_re;
  logic signed [     GAIN_W:0] t2_diff_im;
  logic        [SEG_IDX_W-1:0] next_index;

  assign next_index = t1_base == SEG_IDX_W'(SEG_COUNT - 1) ? t1_base : t1_base + SEG_IDX_W'(1);

  always_ff @(posedge clk) begin
    t2_k       <= t1_k;
    t2_weight  <= WEIGHT_W'(t1_offset * t1_recip);
    t2_base_re <= gain_re[t1_base];
    t2_base_im <= gain_im[t1_base];
    t2_diff_re <= (GAIN_W + 1)'(gain_re[next_index]) - (GAIN_W + 1)'(gain_re[t1_base]);
    t2_diff_im <= (GAIN_W + 1)'(gain_im[next_index]) - (GAIN_W + 1)'(gain_im[t1_base]);
  end

  // T3: interpolation products
  // Each product is taken in two halves of the weight and summed in T4, for timing.
  logic                        t3_valid;
  logic        [SYM_IDX_W-1:0] t3_k;
  logic signed [   PROD_W-1:0] t3_low_re;
  logic signed [   PROD_W-1:0] t3_low_im;
  logic signed [   PROD_W-1:0] t3_high_re;
  logic signed [   PROD_W-1:0] t3_high_im;
  logic signed [   PROD_W-1:0] t3_prod_re;
  logic signed [   PROD_W-1:0] t3_prod_im;
  logic signed [   GAIN_W-1:0] t3_base_re;
  logic signed [   GAIN_W-1:0] t3_base_im;

  always_ff @(posedge clk) begin
    t3_k <= t2_k;
    t3_low_re <= PROD_W'(t2_diff_re) * $signed(PROD_W'({1'b0, t2_weight[WEIGHT_LOW_W-1:0]}));
    t3_low_im <= PROD_W'(t2_diff_im) * $signed(PROD_W'({1'b0, t2_weight[WEIGHT_LOW_W-1:0]}));
    t3_high_re <= PROD_W'(t2_diff_re) * $signed(
        PROD_W'({1'b0, t2_weight[WEIGHT_W-1:WEIGHT_LOW_W]})
    );
    t3_high_im <= PROD_W'(t2_diff_im) * $signed(
        PROD_W'({1'b0, t2_weight[WEIGHT_W-1:WEIGHT_LOW_W]})
    );
    t3_base_re <= t2_base_re;
    t3_base_im <= t2_base_im;
  end

  assign t3_prod_re = (t3_high_re <<< WEIGHT_LOW_W) + t3_low_re;
  assign t3_prod_im = (t3_high_im <<< WEIGHT_LOW_W) + t3_low_im;

  // T4: gain of the symbol and its phase
  logic                          t4_valid;
  logic signed [     GAIN_W-1:0] t4_re;
  logic signed [     GAIN_W-1:0] t4_im;
  logic        [PHASE_IDX_W-1:0] t4_turn;

  assign phase_index = t3_k;

  always_ff @(posedge clk) begin
    t4_re   <= t3_base_re + GAIN_W'((t3_prod_re + PROD_W'(1 << 15)) >>> 16);
    t4_im   <= t3_base_im + GAIN_W'((t3_prod_im + PROD_W'(1 << 15)) >>> 16);
    t4_turn <= phase;
  end

  // T5: sum and difference of the rails
  // A stage of its own for timing. The queue hides the cycle from the regeneration.
  logic                          t5_valid;
  logic signed [     GAIN_W-1:0] t5_re;
  logic signed [     GAIN_W-1:0] t5_im;
  logic signed [       GAIN_W:0] t5_diff;
  logic signed [       GAIN_W:0] t5_sum;
  logic        [PHASE_IDX_W-1:0] t5_turn;

  always_ff @(posedge clk) begin
    t5_re   <= t4_re;
    t5_im   <= t4_im;
    t5_diff <= (GAIN_W + 1)'(t4_re) - (GAIN_W + 1)'(t4_im);
    t5_sum  <= (GAIN_W + 1)'(t4_re) + (GAIN_W + 1)'(t4_im);
    t5_turn <= t4_turn;
  end

  // T6: eighth turn
  logic                       t6_valid;
  logic                       t6_odd;
  logic        [         1:0] t6_quarter;
  logic signed [EIGHTH_W-1:0] t6_x;
  logic signed [EIGHTH_W-1:0] t6_y;

  always_ff @(posedge clk) begin
    t6_odd     <= t5_turn[0];
    t6_quarter <= t5_turn[2:1];
    if (t5_turn[0]) begin
      t6_x <= EIGHTH_W'(t5_diff) * $signed(EIGHTH_W'(ROT45));
      t6_y <= EIGHTH_W'(t5_sum) * $signed(EIGHTH_W'(ROT45));
    end else begin
      t6_x <= EIGHTH_W'(t5_re);
      t6_y <= EIGHTH_W'(t5_im);
    end
  end

  // T7: quarter turns into the queue
  logic signed [GAIN_W-1:0] rounded_x;
  logic signed [GAIN_W-1:0] rounded_y;
  logic signed [GAIN_W-1:0] turned_x;
  logic signed [GAIN_W-1:0] turned_y;

  always_comb begin
    if (t6_odd) begin
      rounded_x = GAIN_W'((t6_x + EIGHTH_W'(1 << 14)) >>> 15);
      rounded_y = GAIN_W'((t6_y + EIGHTH_W'(1 << 14)) >>> 15);
    end else begin
      rounded_x = GAIN_W'(t6_x);
      rounded_y = GAIN_W'(t6_y);
    end
    case (t6_quarter)
      2'd0: begin
        turned_x = rounded_x;
        turned_y = rounded_y;
      end
      2'd1: begin
        turned_x = -rounded_y;
        turned_y = rounded_x;
      end
      2'd2: begin
        turned_x = -rounded_x;
        turned_y = -rounded_y;
      end
      default: begin
        turned_x = rounded_y;
        turned_y = -rounded_x;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      t3_valid <= 1'b0;
      t4_valid <= 1'b0;
      t5_valid <= 1'b0;
      t6_valid <= 1'b0;
    end else begin
      t1_valid <= issue;
      t2_valid <= t1_valid;
      t3_valid <= t2_valid;
      t4_valid <= t3_valid;
      t5_valid <= t4_valid;
      t6_valid <= t5_valid;
    end
  end

  // QUEUE
  logic signed [GAIN_W-1:0] queue_re  [DEPTH];
  logic signed [GAIN_W-1:0] queue_im  [DEPTH];
  logic        [ PTR_W-1:0] write_ptr;
  logic        [ PTR_W-1:0] read_ptr;
  logic        [   PTR_W:0] filled;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      filled    <= '0;
    end else begin
      if (t6_valid) write_ptr <= write_ptr + PTR_W'(1);
      if (pop) read_ptr <= read_ptr + PTR_W'(1);
      filled <= filled + (PTR_W + 1)'(t6_valid) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (t6_valid) begin
      queue_re[write_ptr] <= turned_x;
      queue_im[write_ptr] <= turned_y;
    end
  end

  assign out_valid = filled != '0;
  assign out_re    = queue_re[read_ptr];
  assign out_im    = queue_im[read_ptr];

endmodule

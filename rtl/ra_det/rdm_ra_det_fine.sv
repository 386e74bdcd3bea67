// Fine timing, carrier offset and metric of one candidate position.
module rdm_ra_det_fine
  import rdm_ra_pkg::*;
  import rdm_ra_det_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  rec_t                position,
    input  logic  [FS_ADDR_W:0] base,      // slot start sample
    output logic                done,
    output cand_t               cand
);

  localparam int unsigned XY_W = 32;
  localparam int unsigned Z_W = 24;
  localparam int unsigned HALF_TURN = 1 << 21;  // 2^-22 cycle units
  localparam int unsigned FREQ_SHIFT = 6;
  localparam int unsigned CMP_W = F_W + 7;
  localparam int unsigned DIV_STEPS = METRIC_W;
  localparam int unsigned STEP_W = $clog2(DIV_STEPS + 1);
  localparam int unsigned SPOS_W = POS_W + 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_FINISH
  } state_e;

  state_e state;

  // PEAK OF F NEXT TO THE POSITION
  logic [1:0] peak;  // fwin index of the peak, 1 .. 3
  logic [F_W-1:0] f_before;
  logic [F_W-1:0] f_peak;
  logic [F_W-1:0] f_after;

  logic before_higher;
  logic after_over_centre;
  logic after_over_before;

  // The three comparisons run side by side, and the walk only picks among their results.
  assign before_higher     = position.fwin[1] > position.fwin[2];
  assign after_over_centre = position.fwin[3] > position.fwin[2];
  assign after_over_before = position.fwin[3] > position.fwin[1];

  always_comb begin
    if (before_higher ? after_over_before : after_over_centre) begin
      peak = 2'd3;
    end else if (before_higher) begin
      peak = 2'd1;
    end else begin
      peak = 2'd2;
    end
    f_before = position.fwin[peak-1];
    f_peak   = position.fwin[peak];
    f_after  = position.fwin[peak+1];
  end

  // PARABOLA VERTEX BY COMPARISONS
  logic        [   F_W-1:0] before_q;
  logic        [   F_W-1:0] peak_f_q;
  logic        [   F_W-1:0] after_q;
  logic signed [ CMP_W-1:0] curve;  // 2m - a - c
  logic        [ CMP_W-1:0] slope_up;  // c - a
  logic        [ CMP_W-1:0] slope_down;  // a - c
  logic        [ CMP_W-1:0] scaled_slope;  // 16 |c - a|
  logic signed [ CMP_W-1:0] bound;  // (2n - 1) curve
  logic                     after_higher;
  logic        [       3:0] fraction;
  logic        [STEP_W-1:0] step;
  logic        [       1:0] peak_q;

  // METRIC BY RESTORING DIVISION
  logic [T_W-1:0] remainder;
  logic [T_W-1:0] divisor;
  logic [METRIC_W-1:0] quotient;
  logic [METRIC_W-1:0] metric_q;
  logic [T_W:0] doubled;

  assign doubled = {remainder, 1'b0};

  // ANGLE
  logic cordic_start;
  logic cordic_done;
  logic cordic_seen;
  logic signed [XY_W-1:0] cordic_x;
  logic signed [XY_W-1:0] cordic_y;
  logic signed [Z_W-1:0] cordic_z;
  logic signed [Z_W-1:0] angle;
  logic signed [Z_W-1:0] rounded;

  rdm_ra_det_cordic #(
      .XY_W(XY_W),
      .Z_W (Z_W)
  ) u_cordic (
      .clk  (clk),
      .rst_n(rst_n),
      .start(cordic_start),
      .x_in (cordic_x),
      .y_in (cordic_y),
      .z_in (cordic_z),
      .done (cordic_done),
      .z_out(angle)
  );

  // Half a turn first when the vector points left, so the micro-rotations converge.
  always_ff @(posedge clk) begin
    if (start) begin
      if (position.c_re < 0) begin
        cordic_x <= -XY_W'(position.c_re);
        cordic_y <= -XY_W'(position.c_im);
        cordic_z <= Z_W'(HALF_TURN);
      end else begin
        cordic_x <= XY_W'(position.c_re);
        cordic_y <= XY_W'(position.c_im);
        cordic_z <= '0;
      end
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      cordic_start <= 1'b0;
      cordic_seen  <= 1'b0;
      step         <= '0;
      done         <= 1'b0;
    end else begin
      cordic_start <= 1'b0;
      done         <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state        <= ST_RUN;
            cordic_start <= 1'b1;
            cordic_seen  <= 1'b0;
            step         <= '0;
          end
        end
        ST_RUN: begin
          if (step != STEP_W'(DIV_STEPS)) begin
            step <= step + 1'b1;
          end
          if (cordic_done) begin
            cordic_seen <= 1'b1;
          end
          if ((cordic_done || cordic_seen) && step == STEP_W'(DIV_STEPS)) begin
            state <= ST_FINISH;
          end
        end
        default: begin
          state <= ST_IDLE;
          done  <= 1'b1;
        end
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      before_q <= f_before;
      peak_f_q <= f_peak;
      after_q <= f_after;
      fraction <= '0;
      peak_q <= peak;
      divisor <= position.total;
      remainder <= position.fwin[2];
      quotient <= '0;
      metric_q     <= (position.total == '0) ? '0 :
          (position.fwin[2] >= position.total) ? METRIC_W'(METRIC_FULL) : '0;
    end else if (state == ST_RUN && step != STEP_W'(DIV_STEPS)) begin
      // The parabola is set up in steps 0 and 1 from the registered window, the slope's sign
      // and differences first and the choice between them next, for timing. Its FINE_STEPS
      // comparisons follow in steps 2 on, well inside the division.
      if (step == '0) begin
        curve <= (CMP_W'(peak_f_q) << 1) - CMP_W'(before_q) - CMP_W'(after_q);
        bound <= (CMP_W'(peak_f_q) << 1) - CMP_W'(before_q) - CMP_W'(after_q);
        after_higher <= after_q > before_q;
        slope_up <= CMP_W'(after_q - before_q);
        slope_down <= CMP_W'(before_q - after_q);
      end else if (step == STEP_W'(1)) begin
        scaled_slope <= (after_higher ? slope_up : slope_down) << 4;
      end else begin
        if (step <= STEP_W'(FINE_STEPS + 1) && curve > 0 && $signed(scaled_slope) >= bound) begin
          fraction <= fraction + 1'b1;
        end
        bound <= bound + (curve <<< 1);
      end
      if (doubled >= {1'b0, divisor}) begin
        remainder <= T_W'(doubled - {1'b0, divisor});
        quotient  <= {quotient[METRIC_W-2:0], 1'b1};
      end else begin
        remainder <= T_W'(doubled);
        quotient  <= {quotient[METRIC_W-2:0], 1'b0};
      end
    end
  end

  // RESULT
  logic signed [SPOS_W-1:0] timing;

  assign rounded = (angle + Z_W'(1 << (FREQ_SHIFT - 1))) >>> FREQ_SHIFT;

  always_comb begin
    timing = (SPOS_W'(base) + SPOS_W'(position.index) + SPOS_W'(peak_q) - SPOS_W'(4)) <<< 4;
    if (after_higher) begin
      timing = timing + SPOS_W'(fraction);
    end else begin
      timing = timing - SPOS_W'(fraction);
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_FINISH) begin
      cand.pos    <= (timing < 0) ? '0 : POS_W'(timing);
      cand.freq   <= FREQ_W'(rounded);
      cand.metric <= (divisor == '0 || position.fwin[2] >= divisor) ? metric_q : quotient;
    end
  end

  wire unused_result = ^{rounded[Z_W-1:FREQ_W], position.valid};

endmodule

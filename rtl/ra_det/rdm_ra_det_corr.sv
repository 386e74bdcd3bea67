// Sync word correlation of four neighbouring positions at once, then one position a cycle.
module rdm_ra_det_corr
  import rdm_ra_pkg::*;
  import rdm_ra_det_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     clear,
    input  logic        [       7:0] threshold,    // 1/256
    input  logic        [ IDX_W-1:0] positions,
    // Term issue, one cycle ahead of the read data
    input  logic                     issue,
    input  logic        [       1:0] issue_q,      // sync symbol value of the term
    input  logic                     issue_first,
    input  logic                     issue_last,
    input  logic        [ IDX_W-3:0] issue_group,
    input  logic        [WORD_W-1:0] rd_data,
    // Position stream
    output logic                     pos_valid,
    output logic        [ IDX_W-1:0] pos_index,
    output logic signed [   C_W-1:0] pos_c_re,
    output logic signed [   C_W-1:0] pos_c_im,
    output logic        [   T_W-1:0] pos_total,
    output logic        [   F_W-1:0] pos_mag,
    output logic                     pos_eligible
);

  typedef struct packed {
    logic             valid;
    logic [1:0]       q;
    logic             first;
    logic             last;
    logic [IDX_W-3:0] group;
  } tag_t;

  localparam int unsigned PROD_W = 8 + T_W;

  // TERM PIPELINE
  tag_t tag_read;
  tag_t tag_rot;
  tag_t tag_order;
  tag_t tag_mag;

  logic signed [C_W-1:0] term_re  [LANES];
  logic signed [C_W-1:0] term_im  [LANES];
  logic signed [C_W-1:0] order_re [LANES];
  logic signed [C_W-1:0] order_im [LANES];
  logic signed [C_W-1:0] late_re  [LANES];
  logic signed [C_W-1:0] late_im  [LANES];
  logic        [C_W-1:0] abs_re   [LANES];
  logic        [C_W-1:0] abs_im   [LANES];
  logic        [C_W-1:0] greater  [LANES];
  logic        [C_W-1:0] lesser   [LANES];
  logic        [T_W-1:0] magnitude[LANES];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tag_read  <= '0;
      tag_rot   <= '0;
      tag_order <= '0;
      tag_mag   <= '0;
    end else begin
      tag_read  <= '{issue, issue_q, issue_first, issue_last, issue_group};
      tag_rot   <= tag_read;
      tag_order <= tag_rot;
      tag_mag   <= tag_order;
    end
  end

  logic signed [D_W-1:0] lane_re[LANES];
  logic signed [D_W-1:0] lane_im[LANES];

  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      lane_re[r] = rd_data[r*LANE_W+:D_W];
      lane_im[r] = rd_data[r*LANE_W+D_W+:D_W];
    end
  end

  // Rotation by -q quarter turns takes out the sync word's own turn.
  always_ff @(posedge clk) begin
    for (int r = 0; r < LANES; r++) begin
      case (tag_read.q)
        2'd0: begin
          term_re[r] <= C_W'(lane_re[r]);
          term_im[r] <= C_W'(lane_im[r]);
        end
        2'd1: begin
          term_re[r] <= C_W'(lane_im[r]);
          term_im[r] <= -C_W'(lane_re[r]);
        end
        2'd2: begin
          term_re[r] <= -C_W'(lane_re[r]);
          term_im[r] <= -C_W'(lane_im[r]);
        end
        default: begin
          term_re[r] <= -C_W'(lane_im[r]);
          term_im[r] <= C_W'(lane_re[r]);
        end
      endcase
      abs_re[r] <= abs_c(C_W'(lane_re[r]));
      abs_im[r] <= abs_c(C_W'(lane_im[r]));
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < LANES; r++) begin
      greater[r]   <= (abs_re[r] >= abs_im[r]) ? abs_re[r] : abs_im[r];
      lesser[r]    <= (abs_re[r] >= abs_im[r]) ? abs_im[r] : abs_re[r];
      order_re[r]  <= term_re[r];
      order_im[r]  <= term_im[r];
      magnitude[r] <= mag_ordered(greater[r], lesser[r]);
      late_re[r]   <= order_re[r];
      late_im[r]   <= order_im[r];
    end
  end

  // ACCUMULATORS
  logic signed [  C_W-1:0] acc_re    [LANES];
  logic signed [  C_W-1:0] acc_im    [LANES];
  logic        [  T_W-1:0] acc_total [LANES];
  logic                    acc_final;
  logic        [IDX_W-3:0] acc_group;

  always_ff @(posedge clk) begin
    if (tag_mag.valid) begin
      for (int r = 0; r < LANES; r++) begin
        acc_re[r]    <= (tag_mag.first ? '0 : acc_re[r]) + late_re[r];
        acc_im[r]    <= (tag_mag.first ? '0 : acc_im[r]) + late_im[r];
        acc_total[r] <= (tag_mag.first ? '0 : acc_total[r]) + magnitude[r];
      end
      acc_group <= tag_mag.group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      acc_final <= 1'b0;
    end else begin
      acc_final <= tag_mag.valid && tag_mag.last;
    end
  end

  // GROUP RESULT
  // The next group's first term lands in the accumulators on the same edge that copies them here.
  logic signed [  C_W-1:0] res_re        [LANES];
  logic signed [  C_W-1:0] res_im        [LANES];
  logic        [  T_W-1:0] res_total     [LANES];
  logic        [IDX_W-3:0] res_group;
  logic                    serial_active;
  logic        [      1:0] serial_lane;
  logic        [IDX_W-1:0] serial_index;

  always_ff @(posedge clk) begin
    if (acc_final) begin
      res_re    <= acc_re;
      res_im    <= acc_im;
      res_total <= acc_total;
      res_group <= acc_group;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      serial_active <= 1'b0;
      serial_lane   <= '0;
    end else if (acc_final) begin
      serial_active <= 1'b1;
      serial_lane   <= '0;
    end else if (serial_active) begin
      serial_lane <= serial_lane + 1'b1;
      if (serial_lane == 2'd3) begin
        serial_active <= 1'b0;
      end
    end
  end

  assign serial_index = {res_group, serial_lane};

  wire unused_late_q = ^tag_mag.q;

  // POSITION PIPELINE
  logic                     e1_valid;
  logic                     e2_valid;
  logic                     e3_valid;
  logic        [ IDX_W-1:0] e1_index;
  logic        [ IDX_W-1:0] e2_index;
  logic        [ IDX_W-1:0] e3_index;
  logic signed [   C_W-1:0] e1_re;
  logic signed [   C_W-1:0] e1_im;
  logic signed [   C_W-1:0] e2_re;
  logic signed [   C_W-1:0] e2_im;
  logic signed [   C_W-1:0] e3_re;
  logic signed [   C_W-1:0] e3_im;
  logic        [   T_W-1:0] e1_total;
  logic        [   T_W-1:0] e2_total;
  logic        [   T_W-1:0] e3_total;
  logic        [   C_W-1:0] e1_abs_re;
  logic        [   C_W-1:0] e1_abs_im;
  logic        [   C_W-1:0] e2_greater;
  logic        [   C_W-1:0] e2_lesser;
  logic        [       7:0] threshold_q;
  logic        [PROD_W-1:0] e2_bound_low;  // threshold in two halves, for timing
  logic        [PROD_W-1:0] e2_bound_high;
  logic        [PROD_W-1:0] e3_bound;
  logic        [   F_W-1:0] e3_mag;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      e1_valid  <= 1'b0;
      e2_valid  <= 1'b0;
      e3_valid  <= 1'b0;
      pos_valid <= 1'b0;
    end else begin
      e1_valid  <= serial_active && serial_index < positions;
      e2_valid  <= e1_valid;
      e3_valid  <= e2_valid;
      pos_valid <= e3_valid;
    end
  end

  // The threshold is held for a whole visit, so it is taken through a flop of its own and the bound
  // multipliers start from a register, wherever the detector's setting register is placed.
  always_ff @(posedge clk) begin
    threshold_q <= threshold;
  end

  always_ff @(posedge clk) begin
    e1_index  <= serial_index;
    e1_re     <= res_re[serial_lane];
    e1_im     <= res_im[serial_lane];
    e1_total  <= res_total[serial_lane];
    e1_abs_re <= abs_c(res_re[serial_lane]);
    e1_abs_im <= abs_c(res_im[serial_lane]);

    e2_index      <= e1_index;
    e2_re         <= e1_re;
    e2_im         <= e1_im;
    e2_total      <= e1_total;
    e2_greater    <= (e1_abs_re >= e1_abs_im) ? e1_abs_re : e1_abs_im;
    e2_lesser     <= (e1_abs_re >= e1_abs_im) ? e1_abs_im : e1_abs_re;
    e2_bound_low  <= PROD_W'(threshold_q[3:0]) * PROD_W'(e1_total);
    e2_bound_high <= PROD_W'(threshold_q[7:4]) * PROD_W'(e1_total);

    e3_index <= e2_index;
    e3_re    <= e2_re;
    e3_im    <= e2_im;
    e3_total <= e2_total;
    e3_mag   <= mag_ordered(e2_greater, e2_lesser);
    e3_bound <= (e2_bound_high << 4) + e2_bound_low;

    pos_index    <= e3_index;
    pos_c_re     <= e3_re;
    pos_c_im     <= e3_im;
    pos_total    <= e3_total;
    pos_mag      <= e3_mag;
    pos_eligible <= e3_total != '0 && {e3_mag, 8'd0} >= e3_bound;
  end

endmodule

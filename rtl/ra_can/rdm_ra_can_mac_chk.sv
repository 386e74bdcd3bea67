// Assertions that the canceller's sliced sums of products match whole products.
module rdm_ra_can_mac_chk
  import rdm_ra_can_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        issue,
    input mac_job_e                    job,
    input logic        [SEG_IDX_W-1:0] index,
    input logic signed [   MEAN_W-1:0] a0,
    input logic signed [   MEAN_W-1:0] b0,
    input logic signed [   MEAN_W-1:0] a1,
    input logic signed [   MEAN_W-1:0] b1,
    input logic                        busy,
    input logic signed [    EST_W-1:0] err,
    input logic signed [    EST_W-1:0] power,
    input logic signed [    EST_W-1:0] slope_re,
    input logic signed [    EST_W-1:0] slope_im,
    input logic                        gain_valid,
    input logic                        gain_imag,
    input logic        [SEG_IDX_W-1:0] gain_index,
    input logic signed [   GAIN_W-1:0] gain
);

  localparam int unsigned LATENCY = 4;  // issue to gain_valid

  // WHOLE PRODUCTS
  longint sum_of_products;
  longint difference_of_products;
  longint expected_gain;
  logic   gain_job;

  logic                   ref_valid;  // from the first clear after reset
  longint                 ref_err;
  longint                 ref_power;
  longint                 ref_slope_re;
  longint                 ref_slope_im;
  logic                   gain_due                                       [LATENCY];
  logic                   imag_due                                       [LATENCY];
  logic   [SEG_IDX_W-1:0] index_due                                      [LATENCY];
  longint                 gain_value_due                                 [LATENCY];

  assign sum_of_products = longint'(a0) * longint'(b0) + longint'(a1) * longint'(b1);
  assign difference_of_products = longint'(a0) * longint'(b0) - longint'(a1) * longint'(b1);
  assign gain_job = job == MAC_GAIN_RE || job == MAC_GAIN_IM;
  assign expected_gain = ((longint'(a1) * (64'sd1 <<< GAIN_SPLIT) + longint'(a0)) * longint'(b0) +
                          (64'sd1 <<< 11)) >>> 12;

  always_ff @(posedge clk) begin
    if (!rst_n) ref_valid <= 1'b0;
    else if (clear) ref_valid <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      ref_err      <= 0;
      ref_power    <= 0;
      ref_slope_re <= 0;
      ref_slope_im <= 0;
    end else if (issue) begin
      case (job)
        MAC_POWER:     ref_power <= ref_power + sum_of_products;
        MAC_SLOPE_RE:  ref_slope_re <= ref_slope_re + sum_of_products;
        MAC_SLOPE_IM:  ref_slope_im <= ref_slope_im + difference_of_products;
        MAC_ERR_LATE:  ref_err <= ref_err + sum_of_products;
        MAC_ERR_EARLY: ref_err <= ref_err - sum_of_products;
        default:       ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) gain_due[i] <= 1'b0;
    end else begin
      gain_due[0] <= issue && gain_job;
      for (int i = 1; i < LATENCY; i++) gain_due[i] <= gain_due[i-1];
    end
  end

  always_ff @(posedge clk) begin
    imag_due[0]       <= job == MAC_GAIN_IM;
    index_due[0]      <= index;
    gain_value_due[0] <= expected_gain;
    for (int i = 1; i < LATENCY; i++) begin
      imag_due[i]       <= imag_due[i-1];
      index_due[i]      <= index_due[i-1];
      gain_value_due[i] <= gain_value_due[i-1];
    end
  end

  // JOBS
  property p_clear_idle;
    @(posedge clk) disable iff (!rst_n) clear |-> !busy && !issue;
  endproperty
  assert property (p_clear_idle);

  property p_gain_low_part_unsigned;
    @(posedge clk) disable iff (!rst_n) issue && gain_job |-> a0 >= 0 && b0 == b1;
  endproperty
  assert property (p_gain_low_part_unsigned);

  // ESTIMATES
  property p_estimates_exact;
    @(posedge clk) disable iff (!rst_n) ref_valid && !busy |->
        err == EST_W'(ref_err) && power == EST_W'(ref_power) &&
        slope_re == EST_W'(ref_slope_re) && slope_im == EST_W'(ref_slope_im);
  endproperty
  assert property (p_estimates_exact);

  // GAINS
  property p_gain_when_due;
    @(posedge clk) disable iff (!rst_n) gain_valid == gain_due[LATENCY-1];
  endproperty
  assert property (p_gain_when_due);

  property p_gain_exact;
    @(posedge clk) disable iff (!rst_n) gain_valid |->
        gain == GAIN_W'(gain_value_due[LATENCY-1]) && gain_imag == imag_due[LATENCY-1] &&
        gain_index == index_due[LATENCY-1];
  endproperty
  assert property (p_gain_exact);

endmodule

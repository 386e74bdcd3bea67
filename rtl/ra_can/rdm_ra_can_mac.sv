// Products of segment means and gains, summed into the estimates in two slices a cycle apart.
module rdm_ra_can_mac
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // JOBS
    input  logic                        clear,  // the estimates start again from zero
    input  logic                        issue,
    input  mac_job_e                    job,
    input  logic        [SEG_IDX_W-1:0] index,  // segment of a gain
    input  logic signed [   MEAN_W-1:0] a0,     // low part of S_j in a gain, unsigned
    input  logic signed [   MEAN_W-1:0] b0,
    input  logic signed [   MEAN_W-1:0] a1,     // high part of S_j in a gain
    input  logic signed [   MEAN_W-1:0] b1,
    output logic                        busy,

    // ESTIMATES, final while busy is low
    output logic signed [EST_W-1:0] err,
    output logic signed [EST_W-1:0] power,
    output logic signed [EST_W-1:0] slope_re,
    output logic signed [EST_W-1:0] slope_im,

    // GAINS
    output logic                        gain_valid,
    output logic                        gain_imag,
    output logic        [SEG_IDX_W-1:0] gain_index,
    output logic signed [   GAIN_W-1:0] gain
);

  localparam int unsigned LANES = 2;
  localparam int unsigned TERMS = 2 * LANES;
  localparam int unsigned B_LOW_W = MEAN_W / 2;  // unsigned low part of each multiplier
  localparam int unsigned LOW_PROD_W = MEAN_W + B_LOW_W + 1;
  localparam int unsigned HIGH_PROD_W = 2 * MEAN_W - B_LOW_W;
  localparam int unsigned LOW_W = EST_W / 2;  // low slice of the sums
  localparam int unsigned HIGH_W = EST_W - LOW_W;
  localparam int unsigned CARRY_W = 3;  // carry out of five low slices and the ones of negation
  localparam int unsigned ACCS = 4;
  localparam int unsigned ACC_IDX_W = 2;
  localparam int unsigned GAIN_SHIFT = 12;  // G = R(S·RECIP, 12)

  localparam logic [ACC_IDX_W-1:0] ACC_ERR = 2'd0;
  localparam logic [ACC_IDX_W-1:0] ACC_POWER = 2'd1;
  localparam logic [ACC_IDX_W-1:0] ACC_SLOPE_RE = 2'd2;
  localparam logic [ACC_IDX_W-1:0] ACC_SLOPE_IM = 2'd3;

  function automatic logic [ACC_IDX_W-1:0] target(mac_job_e kind);
    case (kind)
      MAC_POWER:    return ACC_POWER;
      MAC_SLOPE_RE: return ACC_SLOPE_RE;
      MAC_SLOPE_IM: return ACC_SLOPE_IM;
      default:      return ACC_ERR;
    endcase
  endfunction

  function automatic logic is_gain(mac_job_e kind);
    return kind == MAC_GAIN_RE || kind == MAC_GAIN_IM;
  endfunction

  // OPERANDS
  logic                        o_valid;
  mac_job_e                    o_job;
  logic        [SEG_IDX_W-1:0] o_index;
  logic signed [   MEAN_W-1:0] o_a     [LANES];
  logic signed [   MEAN_W-1:0] o_b     [LANES];

  // PRODUCTS
  // Each product is taken in two parts of its multiplier, which the sums put together, for timing.
  logic                          p_valid;
  mac_job_e                      p_job;
  logic        [  SEG_IDX_W-1:0] p_index;
  logic signed [ LOW_PROD_W-1:0] p_low   [LANES];
  logic signed [HIGH_PROD_W-1:0] p_high  [LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      o_valid <= 1'b0;
      p_valid <= 1'b0;
    end else begin
      o_valid <= issue;
      p_valid <= o_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      o_job   <= job;
      o_index <= index;
      o_a[0]  <= a0;
      o_b[0]  <= b0;
      o_a[1]  <= a1;
      o_b[1]  <= b1;
    end
    p_job   <= o_job;
    p_index <= o_index;
    for (int l = 0; l < LANES; l++) begin
      p_low[l]  <= LOW_PROD_W'(o_a[l]) * $signed(LOW_PROD_W'({1'b0, o_b[l][B_LOW_W-1:0]}));
      p_high[l] <= HIGH_PROD_W'(o_a[l]) * HIGH_PROD_W'($signed(o_b[l][MEAN_W-1:B_LOW_W]));
    end
  end

  // TERMS
  // A negated product is added as its complement, and the ones are added to the low slice. In a
  // gain the second lane holds the high part of S_j, which moves its terms up by GAIN_SPLIT.
  logic [  LANES-1:0] negate;
  logic [  EST_W-1:0] term   [TERMS];
  logic [CARRY_W-1:0] ones;

  always_comb begin
    negate[0] = p_job == MAC_ERR_EARLY;
    negate[1] = p_job == MAC_ERR_EARLY || p_job == MAC_SLOPE_IM;
    ones      = '0;
    for (int l = 0; l < LANES; l++) begin
      term[2*l]   = EST_W'(p_low[l]);
      term[2*l+1] = EST_W'(EST_W'(p_high[l]) <<< B_LOW_W);
      if (l == 1 && is_gain(p_job)) begin
        term[2*l]   = term[2*l] << GAIN_SPLIT;
        term[2*l+1] = term[2*l+1] << GAIN_SPLIT;
      end
      if (negate[l]) begin
        term[2*l]   = ~term[2*l];
        term[2*l+1] = ~term[2*l+1];
        ones        = ones + CARRY_W'(2);
      end
    end
  end

  // LOW SLICE
  logic [    ACC_IDX_W-1:0] low_target;
  logic [        LOW_W-1:0] low_base;
  logic [LOW_W+CARRY_W-1:0] low_sum;
  logic [        LOW_W-1:0] acc_low    [ACCS];
  logic [       HIGH_W-1:0] acc_high   [ACCS];

  assign low_target = target(p_job);

  always_comb begin
    low_base = is_gain(p_job) ? LOW_W'(1 << (GAIN_SHIFT - 1)) : acc_low[low_target];
    low_sum  = (LOW_W + CARRY_W)'(low_base) + (LOW_W + CARRY_W)'(ones);
    for (int t = 0; t < TERMS; t++) low_sum = low_sum + (LOW_W + CARRY_W)'(term[t][LOW_W-1:0]);
  end

  logic                     l_valid;
  mac_job_e                 l_job;
  logic     [SEG_IDX_W-1:0] l_index;
  logic     [    LOW_W-1:0] l_low;
  logic     [  CARRY_W-1:0] l_carry;
  logic     [   HIGH_W-1:0] l_high  [TERMS];

  always_ff @(posedge clk) begin
    if (!rst_n) l_valid <= 1'b0;
    else l_valid <= p_valid;
  end

  always_ff @(posedge clk) begin
    l_job   <= p_job;
    l_index <= p_index;
    l_low   <= low_sum[LOW_W-1:0];
    l_carry <= low_sum[LOW_W+:CARRY_W];
    for (int t = 0; t < TERMS; t++) l_high[t] <= term[t][EST_W-1:LOW_W];
  end

  // HIGH SLICE
  logic [ACC_IDX_W-1:0] high_target;
  logic [   HIGH_W-1:0] high_sum;

  assign high_target = target(l_job);

  always_comb begin
    high_sum = is_gain(l_job) ? '0 : acc_high[high_target];
    high_sum = high_sum + HIGH_W'(l_carry);
    for (int t = 0; t < TERMS; t++) high_sum = high_sum + l_high[t];
  end

  // ACCUMULATORS
  // The high slice of a job is added a cycle after its low slice, and so is that of the next job,
  // so jobs on the same estimate may follow each other in every cycle.
  always_ff @(posedge clk) begin
    if (clear) begin
      for (int e = 0; e < ACCS; e++) begin
        acc_low[e]  <= '0;
        acc_high[e] <= '0;
      end
    end else begin
      if (p_valid && !is_gain(p_job)) acc_low[low_target] <= low_sum[LOW_W-1:0];
      if (l_valid && !is_gain(l_job)) acc_high[high_target] <= high_sum;
    end
  end

  assign err      = $signed({acc_high[ACC_ERR], acc_low[ACC_ERR]});
  assign power    = $signed({acc_high[ACC_POWER], acc_low[ACC_POWER]});
  assign slope_re = $signed({acc_high[ACC_SLOPE_RE], acc_low[ACC_SLOPE_RE]});
  assign slope_im = $signed({acc_high[ACC_SLOPE_IM], acc_low[ACC_SLOPE_IM]});

  // GAINS
  /* verilator lint_off UNUSEDSIGNAL */
  logic [EST_W-1:0] gain_sum;  // a gain keeps the bits of its rounded value only
  /* verilator lint_on UNUSEDSIGNAL */

  assign gain_sum = {high_sum, l_low};

  always_ff @(posedge clk) begin
    if (!rst_n) gain_valid <= 1'b0;
    else gain_valid <= l_valid && is_gain(l_job);
  end

  always_ff @(posedge clk) begin
    gain_imag  <= l_job == MAC_GAIN_IM;
    gain_index <= l_index;
    gain       <= gain_sum[GAIN_SHIFT+:GAIN_W];
  end

  assign busy = o_valid || p_valid || l_valid || gain_valid;

endmodule

// Branch metrics, hard decision and add-compare-select, one trellis step a cycle.
module rdm_dec_acs
  import rdm_pkg::*;
  import rdm_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Step issued with its deinterleaver read
    input logic                    step_valid,
    input step_token_t             step,
    input logic        [DIL_W-1:0] dil_data,    // two cycles after step_valid

    // Survivor store write
    output logic                   surv_wr_en,
    output logic [SURV_ADDR_W-1:0] surv_wr_addr,
    output logic [     SURV_W-1:0] surv_wr_data,

    // End of a block
    output logic              block_done,
    output logic              block_bank,
    output logic [STEP_W-1:0] block_last_step
);

  localparam int unsigned SUM_W = SOFT_W + 1;

  // Deinterleaver word fields

  // STEP DELAY TO THE READ DATA
  logic        read_valid[2];
  step_token_t read_step [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid[0] <= 1'b0;
      read_valid[1] <= 1'b0;
    end else begin
      read_valid[0] <= step_valid;
      read_valid[1] <= read_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    read_step[0] <= step;
    read_step[1] <= read_step[0];
  end

  // SOFT SYMBOL
  logic                     soft_valid;
  step_token_t              soft_step;
  logic signed [SOFT_W-1:0] soft_i;
  logic signed [SOFT_W-1:0] soft_q;
  logic                     soft_fade;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      soft_valid <= 1'b0;
    end else begin
      soft_valid <= read_valid[1];
    end
  end

  always_ff @(posedge clk) begin
    soft_step <= read_step[1];
    soft_i    <= dil_data[DIL_I_LSB+:SOFT_W];
    soft_q    <= dil_data[DIL_Q_LSB+:SOFT_W];
    soft_fade <= dil_data[DIL_FADE_BIT];
  end

  // CORRELATION PRODUCTS
  logic                        product_valid;
  step_token_t                 product_step;
  logic                        product_fade;
  logic signed [PRODUCT_W-1:0] product       [4];  // M0 to M3
  logic signed [    SUM_W-1:0] sum_iq;
  logic signed [    SUM_W-1:0] diff_qi;

  assign sum_iq  = SUM_W'(soft_i) + SUM_W'(soft_q);
  assign diff_qi = SUM_W'(soft_q) - SUM_W'(soft_i);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else begin
      product_valid <= soft_valid;
    end
  end

  always_ff @(posedge clk) begin
    product_step <= soft_step;
    product_fade <= soft_fade;
    product[0]   <= PRODUCT_W'(soft_i) <<< 8;
    product[1]   <= PRODUCT_W'(sum_iq) * PRODUCT_W'(181);
    product[2]   <= PRODUCT_W'(soft_q) <<< 8;
    product[3]   <= PRODUCT_W'(diff_qi) * PRODUCT_W'(181);
  end

  // BRANCH METRICS
  logic                     metric_valid;
  logic                     metric_last;
  logic                     metric_bank;
  logic        [STEP_W-1:0] metric_index;
  logic                     metric_fade;
  logic signed [  BM_W-1:0] metric       [NUM_POINTS];  // for the hard decision
  logic signed [  BM_W-1:0] branch_metric[NUM_POINTS];  // zero on an erased symbol

  function automatic logic signed [BM_W-1:0] round_metric(input logic signed [PRODUCT_W:0] value);
    return BM_W'((value + (PRODUCT_W + 1)'(32)) >>> 6);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      metric_valid <= 1'b0;
    end else begin
      metric_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    metric_last  <= product_step.last;
    metric_bank  <= product_step.bank;
    metric_index <= product_step.step;
    metric_fade  <= product_fade;
    for (int point = 0; point < 4; point++) begin
      metric[point] <= round_metric((PRODUCT_W + 1)'(product[point]));
      metric[point+4] <= round_metric(-(PRODUCT_W + 1)'(product[point]));
      branch_metric[point] <= product_fade ? '0 : round_metric((PRODUCT_W + 1)'(product[point]));
      branch_metric[point+4] <= product_fade ? '0 : round_metric(-(PRODUCT_W + 1)'(product[point]));
    end
  end

  // HARD DECISION
  // Each comparison keeps the lower index on a tie, so the smallest m wins. The last of the
  // three comparison levels runs a cycle later, beside the survivor word register.
  logic signed [   BM_W-1:0] pair_value [2];
  logic        [POINT_W-1:0] pair_index [2];
  logic signed [   BM_W-1:0] half_value [2];
  logic        [POINT_W-1:0] half_index [2];
  logic        [POINT_W-1:0] hard_point;

  always_comb begin
    logic signed [   BM_W-1:0] best_value[4];
    logic        [POINT_W-1:0] best_index[4];

    for (int pair = 0; pair < 4; pair++) begin
      if (metric[2*pair] >= metric[2*pair+1]) begin
        best_value[pair] = metric[2*pair];
        best_index[pair] = POINT_W'(2 * pair);
      end else begin
        best_value[pair] = metric[2*pair+1];
        best_index[pair] = POINT_W'(2 * pair + 1);
      end
    end
    for (int pair = 0; pair < 2; pair++) begin
      if (best_value[2*pair] >= best_value[2*pair+1]) begin
        pair_value[pair] = best_value[2*pair];
        pair_index[pair] = best_index[2*pair];
      end else begin
        pair_value[pair] = best_value[2*pair+1];
        pair_index[pair] = best_index[2*pair+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    half_value <= pair_value;
    half_index <= pair_index;
  end

  assign hard_point = (half_value[0] >= half_value[1]) ? half_index[0] : half_index[1];

  // ADD COMPARE SELECT
  logic signed [PM_W-1:0] path_metric[NUM_STATES];
  logic signed [PM_W-1:0] next_metric[NUM_STATES];
  logic [DECISION_W-1:0] decision;

  // All six comparisons run side by side, then one select picks the survivor. Ties go to the
  // smaller u. Each test in the chain only has to beat the inputs after it, because an
  // earlier input that was as large would have been taken already.
  always_comb begin
    logic signed [   PM_W-1:0] candidate[NUM_INPUTS];
    logic                      ge01;
    logic                      ge02;
    logic                      ge03;
    logic                      ge12;
    logic                      ge13;
    logic                      ge23;
    logic        [INPUT_W-1:0] winner;

    for (int state = 0; state < NUM_STATES; state++) begin
      for (int u = 0; u < NUM_INPUTS; u++) begin
        candidate[u] = path_metric[pred_state(STATE_W'(state), INPUT_W'(u))] +
            PM_W'(branch_metric[branch_point(state>=NUM_STATES/2, INPUT_W'(u))]);
      end

      ge01 = candidate[0] >= candidate[1];
      ge02 = candidate[0] >= candidate[2];
      ge03 = candidate[0] >= candidate[3];
      ge12 = candidate[1] >= candidate[2];
      ge13 = candidate[1] >= candidate[3];
      ge23 = candidate[2] >= candidate[3];

      if (ge01 && ge02 && ge03) begin
        winner = 2'd0;
      end else if (ge12 && ge13) begin
        winner = 2'd1;
      end else if (ge23) begin
        winner = 2'd2;
      end else begin
        winner = 2'd3;
      end

      next_metric[state]               = candidate[winner];
      decision[state*INPUT_W+:INPUT_W] = winner;
    end
  end

  // The start metrics are loaded while the first step of a block is one stage away. The step
  // in ACS then is the last of the block before, whose metrics are not needed, and the start
  // mux stays out of the loop.
  always_ff @(posedge clk) begin
    if (product_valid && product_step.first) begin
      for (int state = 0; state < NUM_STATES; state++) begin
        path_metric[state] <= (state == 0) ? '0 : PM_START;
      end
    end else if (metric_valid) begin
      path_metric <= next_metric;
    end
  end

  // SURVIVOR WORD
  logic                  select_valid;
  logic                  select_last;
  logic                  select_bank;
  logic [    STEP_W-1:0] select_index;
  logic                  select_fade;
  logic [DECISION_W-1:0] select_decision;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
      select_last  <= 1'b0;
    end else begin
      select_valid <= metric_valid;
      select_last  <= metric_valid && metric_last;
    end
  end

  always_ff @(posedge clk) begin
    select_bank     <= metric_bank;
    select_index    <= metric_index;
    select_fade     <= metric_fade;
    select_decision <= decision;
  end

  // SURVIVOR WRITE
  logic              write_last;
  logic              write_bank;
  logic [STEP_W-1:0] write_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      surv_wr_en <= 1'b0;
      write_last <= 1'b0;
    end else begin
      surv_wr_en <= select_valid;
      write_last <= select_last;
    end
  end

  always_ff @(posedge clk) begin
    write_bank   <= select_bank;
    write_index  <= select_index;
    surv_wr_data <= {select_fade, hard_point, select_decision};
  end

  assign surv_wr_addr    = {write_bank, write_index};
  assign block_done      = write_last;
  assign block_bank      = write_bank;
  assign block_last_step = write_index;

endmodule

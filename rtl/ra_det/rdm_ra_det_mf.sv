// Matched filter and one-symbol differential products of the detector window, four to a word.
module rdm_ra_det_mf
  import rdm_ra_pkg::*;
  import rdm_ra_tables_pkg::*;
  import rdm_ra_det_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,     // visit start
    input  logic                          in_valid,
    input  logic                          in_last,
    input  logic signed [        X_W-1:0] in_i,
    input  logic signed [        X_W-1:0] in_q,
    output logic                          wr_en,
    output logic        [WORD_ADDR_W-1:0] wr_addr,
    output logic        [     WORD_W-1:0] wr_data,
    output logic                          written    // the window's last word is in the RAM
);

  localparam int unsigned TAPS = MF_TAPS;
  localparam int unsigned HALF = TAPS / 2;
  localparam int unsigned GROUPS = (HALF + 1 + 2) / 3;  // three products a group
  localparam int unsigned PRE_W = X_W + 1;
  localparam int unsigned PROD_W = 2 * Y_W;
  localparam int unsigned BYTE = 8;  // low part of the second factor
  localparam int unsigned PART_W = Y_W + BYTE + 1;
  localparam int unsigned OUT_CNT_W = $clog2(OUTPUTS_MAX + 1);
  localparam int unsigned FILL_W = $clog2(TAPS);
  localparam int RAILS = 2;

  // SAMPLE WINDOW
  logic signed [X_W-1:0] window[RAILS][TAPS];
  logic [FILL_W-1:0] fill;  // samples held, up to TAPS - 1
  logic [8:0] valid_pipe;
  logic [8:0] last_pipe;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      window[0][0] <= in_i;
      window[1][0] <= in_q;
      for (int t = 1; t < TAPS; t++) begin
        window[0][t] <= window[0][t-1];
        window[1][t] <= window[1][t-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fill <= '0;
    end else if (in_valid && fill != FILL_W'(TAPS - 1)) begin
      fill <= fill + 1'b1;
    end
  end

  // Bit 0 marks a full window; each later bit is one pipeline stage further.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_pipe <= '0;
      last_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[7:0], in_valid && fill == FILL_W'(TAPS - 1)};
      last_pipe  <= {last_pipe[7:0], in_valid && in_last};
    end
  end

  // FILTER
  logic signed [   PRE_W-1:0] folded [RAILS] [HALF+1];
  logic signed [MF_ACC_W-1:0] product[RAILS] [HALF+1];
  logic signed [MF_ACC_W-1:0] group  [RAILS] [GROUPS];
  logic signed [MF_ACC_W-1:0] pair   [RAILS] [     2];
  logic signed [     Y_W-1:0] y      [RAILS];

  logic signed [MF_ACC_W-1:0] padded[RAILS][3*GROUPS];

  always_comb begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int t = 0; t < 3 * GROUPS; t++) begin
        padded[rail][t] = (t <= HALF) ? product[rail][t] : '0;
      end
    end
  end

  // The taps are symmetric, so each pair of window samples shares one product.
  always_ff @(posedge clk) begin
    for (int rail = 0; rail < RAILS; rail++) begin
      for (int t = 0; t < HALF; t++) begin
        folded[rail][t] <= PRE_W'(window[rail][t]) + PRE_W'(window[rail][TAPS-1-t]);
      end
      folded[rail][HALF] <= PRE_W'(window[rail][HALF]);

      for (int t = 0; t <= HALF; t++) begin
        product[rail][t] <= MF_ACC_W'(MF_TAP[t]) * MF_ACC_W'(folded[rail][t]);
      end

      for (int g = 0; g < GROUPS; g++) begin
        group[rail][g] <= padded[rail][3*g] + padded[rail][3*g+1] + padded[rail][3*g+2];
      end

      for (int h = 0; h < 2; h++) begin
        pair[rail][h] <= group[rail][3*h] + group[rail][3*h+1] + group[rail][3*h+2];
      end

      y[rail] <= Y_W'((pair[rail][0] + pair[rail][1] + MF_ACC_W'(1 << (Y_SHIFT - 1))) >>> Y_SHIFT);
    end
  end

  // DIFFERENTIAL PRODUCT
  // Each product takes two stages, the first factor times the upper and the lower byte of the
  // second, then their sum, because a 16 x 16 multiplier does not fit one cycle.
  function automatic logic signed [PART_W-1:0] part_high(logic signed [Y_W-1:0] a,
                                                         logic signed [Y_W-BYTE-1:0] b_high);
    logic signed [PART_W-1:0] wide_a;
    logic signed [PART_W-1:0] wide_b;
    wide_a = PART_W'(a);
    wide_b = PART_W'(b_high);
    return wide_a * wide_b;
  endfunction

  function automatic logic signed [PART_W-1:0] part_low(logic signed [Y_W-1:0] a,
                                                        logic [BYTE-1:0] b_low);
    logic signed [PART_W-1:0] wide_a;
    logic signed [PART_W-1:0] wide_b;
    wide_a = PART_W'(a);
    wide_b = $signed(PART_W'(b_low));
    return wide_a * wide_b;
  endfunction

  function automatic logic signed [PROD_W-1:0] part_sum(logic signed [PART_W-1:0] high,
                                                        logic signed [PART_W-1:0] low);
    return (PROD_W'(high) <<< BYTE) + PROD_W'(low);
  endfunction

  logic signed [      Y_W-1:0] delayed     [RAILS][4];  // y one to four outputs back
  logic signed [   PART_W-1:0] high_rr;
  logic signed [   PART_W-1:0] high_ii;
  logic signed [   PART_W-1:0] high_ir;
  logic signed [   PART_W-1:0] high_ri;
  logic signed [   PART_W-1:0] low_rr;
  logic signed [   PART_W-1:0] low_ii;
  logic signed [   PART_W-1:0] low_ir;
  logic signed [   PART_W-1:0] low_ri;
  logic signed [   PROD_W-1:0] cross_rr;
  logic signed [   PROD_W-1:0] cross_ii;
  logic signed [   PROD_W-1:0] cross_ir;
  logic signed [   PROD_W-1:0] cross_ri;
  logic signed [      D_W-1:0] d_re;
  logic signed [      D_W-1:0] d_im;
  logic        [OUT_CNT_W-1:0] out_count;
  logic        [OUT_CNT_W-1:0] part_index;
  logic        [OUT_CNT_W-1:0] cross_index;
  logic        [OUT_CNT_W-1:0] d_index;

  // The first four outputs meet zeros in the delay line; their products are never read.
  always_ff @(posedge clk) begin
    if (clear) begin
      for (int k = 0; k < 4; k++) begin
        delayed[0][k] <= '0;
        delayed[1][k] <= '0;
      end
    end else if (valid_pipe[5]) begin
      for (int rail = 0; rail < RAILS; rail++) begin
        delayed[rail][0] <= y[rail];
        for (int k = 1; k < 4; k++) begin
          delayed[rail][k] <= delayed[rail][k-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      high_rr    <= part_high(y[0], delayed[0][3][Y_W-1:BYTE]);
      high_ii    <= part_high(y[1], delayed[1][3][Y_W-1:BYTE]);
      high_ir    <= part_high(y[1], delayed[0][3][Y_W-1:BYTE]);
      high_ri    <= part_high(y[0], delayed[1][3][Y_W-1:BYTE]);
      low_rr     <= part_low(y[0], delayed[0][3][BYTE-1:0]);
      low_ii     <= part_low(y[1], delayed[1][3][BYTE-1:0]);
      low_ir     <= part_low(y[1], delayed[0][3][BYTE-1:0]);
      low_ri     <= part_low(y[0], delayed[1][3][BYTE-1:0]);
      part_index <= out_count;
    end
    if (valid_pipe[6]) begin
      cross_rr    <= part_sum(high_rr, low_rr);
      cross_ii    <= part_sum(high_ii, low_ii);
      cross_ir    <= part_sum(high_ir, low_ir);
      cross_ri    <= part_sum(high_ri, low_ri);
      cross_index <= part_index;
    end
    if (valid_pipe[7]) begin
      d_re    <= D_W'(((PROD_W + 1)'(cross_rr) + (PROD_W + 1)'(cross_ii)) >>> D_SHIFT);
      d_im    <= D_W'(((PROD_W + 1)'(cross_ir) - (PROD_W + 1)'(cross_ri)) >>> D_SHIFT);
      d_index <= cross_index;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_count <= '0;
    end else if (valid_pipe[5]) begin
      out_count <= out_count + 1'b1;
    end
  end

  // WORD STAGING
  logic [LANE_W-1:0] staged[LANES];
  logic [1:0] lane;

  assign lane = d_index[1:0];

  always_ff @(posedge clk) begin
    if (valid_pipe[8]) begin
      staged[lane] <= {d_im, d_re};
    end
  end

  always_comb begin
    for (int r = 0; r < LANES; r++) begin
      wr_data[r*LANE_W+:LANE_W] = (2'(r) == lane) ? {d_im, d_re} : staged[r];
    end
  end

  // written comes with the last write rather than a cycle after it, which wins back the cycle
  // of the product's second stage, so the correlation still starts two cycles after that write.
  assign wr_en   = valid_pipe[8] && (lane == 2'd3 || last_pipe[8]);
  assign wr_addr = WORD_ADDR_W'(d_index >> 2);
  assign written = valid_pipe[8] && last_pipe[8];

endmodule

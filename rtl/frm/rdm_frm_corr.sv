// Sync-word and postamble correlator over the per-channel soft-symbol history.
module rdm_frm_corr
  import rdm_pkg::*;
  import rdm_frm_pkg::*;
#(
    parameter  int unsigned NUM_CH   = 48,
    localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // history write, one per accepted symbol
    input  logic                         hist_we,
    input  logic        [  CH_IDX_W-1:0] hist_ch,
    input  logic        [HIST_PTR_W-1:0] hist_ptr,
    input  logic signed [    SOFT_W-1:0] hist_i,
    input  logic signed [    SOFT_W-1:0] hist_q,
    // plan from the context stage
    output logic                         plan_ready,
    input  logic                         plan_valid,
    input  desc_t                        plan_desc,
    input  logic                         plan_corr,     // read the history at all
    input  logic        [     LEN_W-1:0] plan_len,
    input  logic        [ PATTERN_W-1:0] plan_pattern,
    input  logic        [    FILL_W-1:0] plan_fill,
    // result into the tail
    output logic                         res_valid,
    output desc_t                        res_desc,
    output logic                         res_detect,
    // channel interlock
    input  logic        [      CH_W-1:0] query_ch,
    output logic                         query_hit
);

  localparam int unsigned HIST_ADDR_W = CH_IDX_W + HIST_PTR_W;
  localparam int unsigned HIST_WORD_W = 2 * SOFT_W;
  localparam int unsigned DELAY = 3;  // tap issue to final sum

  // ISSUE STAGE
  logic iss_valid;
  desc_t iss_desc;
  logic iss_corr;
  logic iss_first;
  logic [LEN_W-1:0] iss_age;  // age of the symbol read this cycle
  logic [HIST_PTR_W-1:0] iss_ptr;
  logic [FILL_W-1:0] iss_fill;
  logic [PATTERN_W-1:0] iss_pattern;
  logic [LEN_W-1:0] iss_len;
  logic iss_enough;  // L symbols since the restart, or since the close for a sync word
  logic iss_last;
  logic iss_use;

  assign iss_last   = !iss_corr || iss_age == '0;
  assign iss_use    = iss_corr && FILL_W'(iss_age) < iss_fill;
  assign plan_ready = !iss_valid || iss_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iss_valid <= 1'b0;
    end else if (plan_ready) begin
      iss_valid <= plan_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (plan_ready) begin
      iss_desc    <= plan_desc;
      iss_corr    <= plan_corr;
      iss_first   <= 1'b1;
      iss_age     <= plan_len - 1'b1;
      iss_ptr     <= HIST_PTR_W'(plan_desc.item.consumed) - HIST_PTR_W'(plan_len) + 1'b1;
      iss_fill    <= plan_fill;
      iss_pattern <= plan_pattern;
      iss_len     <= plan_len;
      iss_enough  <= 32'(plan_fill) >= 32'(plan_len);
    end else begin
      iss_first   <= 1'b0;
      iss_age     <= iss_age - 1'b1;
      iss_ptr     <= iss_ptr + 1'b1;
      iss_pattern <= iss_pattern >> 2;
    end
  end

  // HISTORY
  logic [HIST_WORD_W-1:0] hist_rdata;

  rdm_ram_2p #(
      .DEPTH  (NUM_CH * HIST_DEPTH),
      .WIDTH  (HIST_WORD_W),
      .OUT_REG(1'b1)
  ) u_hist (
      .clk    (clk),
      .wr_en  (hist_we),
      .wr_addr({hist_ch, hist_ptr}),
      .wr_data({hist_i, hist_q}),
      .rd_en  (iss_valid && iss_use),
      .rd_addr(HIST_ADDR_W'({iss_desc.item.hdr.ch[CH_IDX_W-1:0], iss_ptr})),
      .rd_data(hist_rdata)
  );

  // TAP PIPELINE
  typedef struct packed {
    logic       valid;
    logic       use_tap;
    logic [1:0] symbol;
    logic       first;
  } tap_t;

  tap_t tap_issue;
  tap_t tap_read;  // RAM access
  tap_t tap_data;  // registered read data

  assign tap_issue = '{
          valid: iss_valid,
          use_tap: iss_use,
          symbol: iss_pattern[1:0],
          first: iss_first
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_read.valid <= 1'b0;
      tap_data.valid <= 1'b0;
    end else begin
      tap_read.valid <= tap_issue.valid;
      tap_data.valid <= tap_read.valid;
    end
  end

  always_ff @(posedge clk) begin
    tap_read.use_tap <= tap_issue.use_tap;
    tap_read.symbol  <= tap_issue.symbol;
    tap_read.first   <= tap_issue.first;
    tap_data.use_tap <= tap_read.use_tap;
    tap_data.symbol  <= tap_read.symbol;
    tap_data.first   <= tap_read.first;
  end

  // ACCUMULATION
  // Rails are widened by one bit so that negating -64 stays exact.
  logic signed [  SOFT_W:0] rail_i;
  logic signed [  SOFT_W:0] rail_q;
  logic signed [  SOFT_W:0] tap_corr;
  logic        [  SOFT_W:0] tap_abs;
  logic signed [CORR_W-1:0] acc_corr;
  logic        [ ABS_W-1:0] acc_abs;

  assign rail_i = (SOFT_W + 1)'(signed'(hist_rdata[HIST_WORD_W-1-:SOFT_W]));
  assign rail_q = (SOFT_W + 1)'(signed'(hist_rdata[SOFT_W-1:0]));

  always_comb begin
    case (tap_data.symbol)
      2'd0:    tap_corr = rail_i;
      2'd1:    tap_corr = rail_q;
      2'd2:    tap_corr = -rail_i;
      default: tap_corr = -rail_q;
    endcase
    tap_abs = (SOFT_W + 1)'(rail_i < 0 ? -rail_i : rail_i) + (SOFT_W + 1)'(rail_q < 0 ? -rail_q : rail_q);
    if (!tap_data.use_tap) begin
      tap_corr = '0;
      tap_abs  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (tap_data.valid) begin
      if (tap_data.first) begin
        acc_corr <= CORR_W'(tap_corr);
        acc_abs  <= ABS_W'(tap_abs);
      end else begin
        acc_corr <= acc_corr + CORR_W'(tap_corr);
        acc_abs  <= acc_abs + ABS_W'(tap_abs);
      end
    end
  end

  // DESCRIPTOR DELAY
  logic              delay_valid [DELAY];
  desc_t             delay_desc  [DELAY];
  logic  [LEN_W-1:0] delay_len   [DELAY];
  logic              delay_enough[DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) begin
        delay_valid[stage] <= 1'b0;
      end
    end else begin
      delay_valid[0] <= iss_valid && iss_last;
      for (int stage = 1; stage < DELAY; stage++) begin
        delay_valid[stage] <= delay_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    delay_desc[0]   <= iss_desc;
    delay_len[0]    <= iss_len;
    delay_enough[0] <= iss_enough;
    for (int stage = 1; stage < DELAY; stage++) begin
      delay_desc[stage]   <= delay_desc[stage-1];
      delay_len[stage]    <= delay_len[stage-1];
      delay_enough[stage] <= delay_enough[stage-1];
    end
  end

  // THRESHOLD
  // THR * A by shifts and adds, exact for any 5-bit field value.
  logic [PROD_W-1:0] thr_abs;
  logic [PROD_W-1:0] corr_scaled;
  logic [ THR_W-1:0] thr;
  logic              detect;

  assign thr = delay_desc[DELAY-1].thr;

  always_comb begin
    thr_abs = '0;
    for (int bit_index = 0; bit_index < THR_W; bit_index++) begin
      if (thr[bit_index]) begin
        thr_abs = thr_abs + (PROD_W'(acc_abs) << bit_index);
      end
    end
  end

  // A nearly empty window (the zeros after a restart, or silence) must not fire.
  logic [ABS_W-1:0] abs_floor;

  assign abs_floor = ABS_W'(delay_len[DELAY-1]) << 3;
  assign corr_scaled = PROD_W'(unsigned'(acc_corr)) << 4;
  assign detect      = acc_corr > 0 && corr_scaled >= thr_abs && acc_abs >= abs_floor &&
                       delay_enough[DELAY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= delay_valid[DELAY-1];
    end
  end

  always_ff @(posedge clk) begin
    res_desc   <= delay_desc[DELAY-1];
    res_detect <= detect;
  end

  // INTERLOCK
  always_comb begin
    query_hit = (iss_valid && iss_desc.item.hdr.ch == query_ch) ||
                (res_valid && res_desc.item.hdr.ch == query_ch);
    for (int stage = 0; stage < DELAY; stage++) begin
      if (delay_valid[stage] && delay_desc[stage].item.hdr.ch == query_ch) begin
        query_hit = 1'b1;
      end
    end
  end

endmodule

// Shadow loader that fetches a channel's framer fields for its APPLY marker.
module rdm_frm_load
  import rdm_pkg::*;
  import rdm_frm_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic                   [CH_W-1:0] start_ch,
    output logic                              done,
    output cfg_t                              cfg,
           rdm_shadow_rd_if.client            shadow
);

  localparam int unsigned WORD_COUNT_W = 3;

  logic [        CH_W-1:0] load_ch;
  logic [WORD_COUNT_W-1:0] requested;
  logic [WORD_COUNT_W-1:0] received;

  assign shadow.req  = requested != WORD_COUNT_W'(LOAD_WORDS);
  assign shadow.ch   = load_ch;
  assign shadow.word = 4'(SH_SHAPE + 32'(requested));
  assign done        = received == WORD_COUNT_W'(LOAD_WORDS);

  // REQUESTS AND RESPONSES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested <= WORD_COUNT_W'(LOAD_WORDS);
      received  <= WORD_COUNT_W'(LOAD_WORDS);
    end else if (start) begin
      requested <= '0;
      received  <= '0;
    end else begin
      if (shadow.req && shadow.gnt) begin
        requested <= requested + 1'b1;
      end
      if (shadow.rvalid) begin
        received <= received + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      load_ch <= start_ch;
    end
  end

  // FIELDS
  // Words arrive in request order, SH_SHAPE first.
  // verilator lint_off UNUSEDSIGNAL
  sh_shape_t    shape_word;  // reserved bits are ignored
  sh_sync_cfg_t sync_word;
  sh_post_cfg_t post_word;
  // verilator lint_on UNUSEDSIGNAL

  assign shape_word = shadow.rdata;
  assign sync_word  = shadow.rdata;
  assign post_word  = shadow.rdata;

  always_ff @(posedge clk) begin
    if (shadow.rvalid) begin
      case (received)
        WORD_COUNT_W'(SH_SHAPE - SH_SHAPE): begin
          cfg.rows       <= shape_word.rows;
          cfg.cols       <= shape_word.cols;
          cfg.max_blocks <= shape_word.max_blocks;
        end
        WORD_COUNT_W'(SH_SYNC_CFG - SH_SHAPE): begin
          cfg.sync_len <= sync_word.sync_len;
          cfg.sync_thr <= sync_word.sync_thr;
        end
        WORD_COUNT_W'(SH_POST_CFG - SH_SHAPE): begin
          cfg.post_len   <= post_word.post_len;
          cfg.post_thr   <= post_word.post_thr;
          cfg.post_win   <= post_word.post_win;
          cfg.fade_limit <= post_word.fade_limit;
        end
        WORD_COUNT_W'(SH_SYNC_LO - SH_SHAPE): cfg.sync_pattern[0+:REG_W] <= shadow.rdata;
        WORD_COUNT_W'(SH_SYNC_HI - SH_SHAPE): cfg.sync_pattern[REG_W+:REG_W] <= shadow.rdata;
        WORD_COUNT_W'(SH_POST_LO - SH_SHAPE): cfg.post_pattern[0+:REG_W] <= shadow.rdata;
        default:                              cfg.post_pattern[REG_W+:REG_W] <= shadow.rdata;
      endcase
    end
  end

endmodule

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
  always_ff @(posedge clk) begin
    if (shadow.rvalid) begin
      case (received)
        3'd0: begin
          cfg.rows       <= shadow.rdata[4:0];
          cfg.cols       <= shadow.rdata[12:8];
          cfg.max_blocks <= shadow.rdata[21:16];
        end
        3'd1: begin
          cfg.sync_len <= shadow.rdata[5:0];
          cfg.sync_thr <= shadow.rdata[12:8];
        end
        3'd2: begin
          cfg.post_len   <= shadow.rdata[5:0];
          cfg.post_thr   <= shadow.rdata[12:8];
          cfg.post_win   <= shadow.rdata[18:16];
          cfg.fade_limit <= shadow.rdata[31:20];
        end
        3'd3:    cfg.sync_pattern[31:0] <= shadow.rdata;
        3'd4:    cfg.sync_pattern[63:32] <= shadow.rdata;
        3'd5:    cfg.post_pattern[31:0] <= shadow.rdata;
        default: cfg.post_pattern[63:32] <= shadow.rdata;
      endcase
    end
  end

endmodule

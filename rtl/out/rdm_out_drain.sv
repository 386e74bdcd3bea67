// Drains queued bursts from the page pool onto the output stream.
module rdm_out_drain #(
    parameter  int unsigned PAGES    = 512,
    localparam int unsigned PAGE_W   = $clog2(PAGES),
    localparam int unsigned OFFSET_W = $clog2(rdm_pkg::PAGE_WORDS),
    localparam int unsigned POOL_AW  = PAGE_W + OFFSET_W,
    localparam int unsigned POOL_W   = $bits(rdm_pkg::pool_word_t),
    localparam int unsigned BURST_W  = rdm_pkg::CH_W + PAGE_W + 19
) (
    input logic clk,
    input logic rst_n,

    // burst queue head
    input  logic               burst_valid,
    input  logic [BURST_W-1:0] burst_data,
    output logic               burst_pop,

    // pool read slot, taken only when the input pipeline leaves the port free
    input  logic               pool_busy,
    output logic               pool_read,
    output logic [POOL_AW-1:0] pool_addr,
    input  logic [ POOL_W-1:0] pool_rdata,

    // free list
    output logic                     release_valid,
    output logic [       PAGE_W-1:0] release_page,
    output logic [rdm_pkg::CH_W-1:0] release_ch,
    input  logic                     release_ready,
    output logic                     next_req,
    output logic [       PAGE_W-1:0] next_page,
    input  logic                     next_gnt,
    input  logic                     next_rvalid,
    input  logic [       PAGE_W-1:0] next_rdata,

    // output stream
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic [                31:0] m_axis_tdata,
    output logic [rdm_pkg::TUSER_W-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,

    output logic                     deliver_valid,
    output logic [rdm_pkg::CH_W-1:0] deliver_ch,
    output logic                     overflow
);

  import rdm_pkg::*;

  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [PAGE_W-1:0] first;
    logic [15:0]       bits;
    end_cause_e        cause;
    logic              dropped;
  } burst_t;

  burst_t burst;

  assign burst = burst_t'(burst_data);

  localparam int unsigned WORD_IDX_W = 10;  // up to 513 words a burst
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 4);
  localparam int unsigned OUT_LIMIT = 8;  // queued plus in flight

  typedef struct packed {
    logic        last;
    tuser_t      user;
    logic [31:0] data;
  } out_word_t;

  typedef struct packed {
    logic      status;
    out_word_t word;
  } pending_t;

  // CURRENT BURST
  logic                        active;
  logic       [      CH_W-1:0] cur_ch;
  logic       [          15:0] cur_bits;
  end_cause_e                  cur_cause;
  logic                        cur_dropped;
  logic       [WORD_IDX_W-1:0] word_idx;
  logic       [WORD_IDX_W-1:0] word_last;
  logic       [    PAGE_W-1:0] page;
  logic       [    PAGE_W-1:0] page_next;
  logic                        next_valid;
  logic                        next_wait;

  logic                  start;
  logic [WORD_IDX_W-1:0] start_last;

  assign start_last = WORD_IDX_W'((32'(burst.bits) + 32'd31) >> 5);
  assign start      = !active && burst_valid;
  assign burst_pop  = start;

  // ISSUE
  logic                     credit;
  logic                     issue;
  logic                     is_status;
  logic                     is_last;
  logic                     new_page;
  logic                     frees_page;
  logic                     more_pages;
  logic     [   PAGE_W-1:0] page_now;
  logic     [ OFFSET_W-1:0] offset;
  logic     [OUT_CNT_W-1:0] out_count;
  logic     [          1:0] in_flight;
  pending_t                 pend1;
  pending_t                 pend2;
  logic                     pend1_valid;
  logic                     pend2_valid;

  assign offset     = word_idx[OFFSET_W-1:0];
  assign is_status  = (word_idx == '0);
  assign is_last    = (word_idx == word_last);
  assign new_page   = !is_status && (offset == '0);
  assign page_now   = new_page ? page_next : page;
  assign frees_page = is_last || (offset == OFFSET_W'(PAGE_WORDS - 1));
  assign more_pages = (word_last[WORD_IDX_W-1:OFFSET_W] != word_idx[WORD_IDX_W-1:OFFSET_W]);
  assign in_flight  = 2'(pend1_valid) + 2'(pend2_valid);
  assign credit     = (32'(out_count) + 32'(in_flight)) < OUT_LIMIT;

  // A page is freed only after its link has been read, because the free list
  // rewrites the link of its tail page.
  always_comb begin
    issue = active && credit;
    if (new_page && !next_valid) begin
      issue = 1'b0;
    end
    if (!is_status && pool_busy) begin
      issue = 1'b0;
    end
    if (frees_page && !release_ready) begin
      issue = 1'b0;
    end
    if (frees_page && more_pages && !next_valid) begin
      issue = 1'b0;
    end
  end

  assign pool_read     = issue && !is_status;
  assign pool_addr     = {page_now, offset};
  assign release_valid = issue && frees_page;
  assign release_page  = page_now;
  assign release_ch    = cur_ch;

  // NEXT PAGE LINK
  assign next_req  = active && !next_valid && !next_wait && more_pages && !new_page;
  assign next_page = page;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      next_valid <= 1'b0;
      next_wait  <= 1'b0;
    end else begin
      if (start) begin
        active     <= 1'b1;
        next_valid <= 1'b0;
        next_wait  <= 1'b0;
      end else begin
        if (next_gnt) begin
          next_wait <= 1'b1;
        end
        if (next_rvalid) begin
          next_wait  <= 1'b0;
          next_valid <= 1'b1;
        end
        if (issue && new_page) begin
          next_valid <= 1'b0;
        end
        if (issue && is_last) begin
          active <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cur_ch      <= burst.ch;
      cur_bits    <= burst.bits;
      cur_cause   <= burst.cause;
      cur_dropped <= burst.dropped;
      word_idx    <= '0;
      word_last   <= start_last;
      page        <= burst.first;
    end else if (issue) begin
      word_idx <= word_idx + 1'b1;
      page     <= page_now;
    end
    if (next_rvalid) begin
      page_next <= next_rdata;
    end
  end

  // READ PIPELINE
  // Status words travel beside the two-cycle pool read so that words stay in order.
  pending_t     issued;
  status_word_t status_word;

  always_comb begin
    status_word         = '0;
    status_word.dropped = cur_dropped;
    status_word.cause   = cur_cause;
    status_word.ch      = cur_ch;
    status_word.bits    = cur_bits;
  end

  always_comb begin
    issued                     = '0;
    issued.status              = is_status;
    issued.word.last           = is_last;
    issued.word.user.ch        = cur_ch;
    issued.word.user.start     = is_status;
    issued.word.user.last      = is_last;
    issued.word.user.truncated = (cur_cause == END_TRUNCATED);
    issued.word.data           = status_word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend1_valid <= 1'b0;
      pend2_valid <= 1'b0;
    end else begin
      pend1_valid <= issue;
      pend2_valid <= pend1_valid;
    end
  end

  always_ff @(posedge clk) begin
    pend1 <= issued;
    pend2 <= pend1;
  end

  out_word_t  arrived;
  pool_word_t pool_word;

  assign pool_word = pool_rdata;

  always_comb begin
    arrived = pend2.word;
    if (!pend2.status) begin
      arrived.data         = pool_word.data;
      arrived.user.fade    = pool_word.fade;
      arrived.user.quality = pool_word.quality;
    end
  end

  // OUTPUT QUEUE
  logic      out_valid;
  out_word_t out_word;
  logic      out_overflow;

  rdm_out_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH($bits(out_word_t))
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pend2_valid),
      .push_data(arrived),
      .pop      (m_axis_tready),
      .out_valid(out_valid),
      .out_data (out_word),
      .count    (out_count),
      .overflow (out_overflow)
  );

  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata  = out_word.data;
  assign m_axis_tuser  = out_word.user;
  // Gate TLAST with valid so that it is known from reset, because the queue data stage is not reset
  assign m_axis_tlast  = out_valid && out_word.last;
  assign overflow      = out_overflow;

  // DELIVERY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      deliver_valid <= 1'b0;
    end else begin
      deliver_valid <= out_valid && m_axis_tready && out_word.last;
    end
    deliver_ch <= out_word.user.ch;
  end

endmodule

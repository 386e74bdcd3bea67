// Output unit: packs decoded bursts into the page pool and forwards them whole.
module rdm_out #(
    parameter int unsigned NUM_CH     = 48,
    parameter int unsigned POOL_WORDS = 8192
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
           rdm_dec_out_if.sink                        in,
    output logic                                      m_axis_tvalid,
    input  logic                                      m_axis_tready,
    output logic               [                31:0] m_axis_tdata,
    output logic               [rdm_pkg::TUSER_W-1:0] m_axis_tuser,
    output logic                                      m_axis_tlast,
           rdm_out_ctl_if.out                         ctl,
           rdm_overflow_if.out                        overflow
);

  import rdm_pkg::*;

  localparam int unsigned PAGES = POOL_WORDS / PAGE_WORDS;
  localparam int unsigned PAGE_W = $clog2(PAGES);
  localparam int unsigned OFFSET_W = $clog2(PAGE_WORDS);
  localparam int unsigned POOL_AW = PAGE_W + OFFSET_W;
  localparam int unsigned POOL_W = $bits(pool_word_t);
  localparam int unsigned PAGE_CNT_W = 10;
  localparam int unsigned CACHE_DEPTH = NUM_CH + 4;
  localparam int unsigned BURST_W = CH_W + PAGE_W + 19;
  localparam int unsigned IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // Fields of the payload bit count: the symbol within its word and the word within its page
  localparam int unsigned SYMBOL_LSB = 1;
  localparam int unsigned SYMBOL_W = 4;
  localparam int unsigned WORD_LSB = SYMBOL_LSB + SYMBOL_W;

  // CONTEXT AND QUEUE ENTRY
  typedef struct packed {
    logic [31:0]           data;
    logic                  fade;
    logic [2:0]            quality;
    logic [15:0]           bits;     // payload bits so far, two a symbol
    logic [PAGE_W-1:0]     page;
    logic [PAGE_W-1:0]     first;
    logic [PAGE_CNT_W-1:0] pages;
  } ctx_t;

  typedef struct packed {
    logic [CH_W-1:0]   ch;
    logic [PAGE_W-1:0] first;
    logic [15:0]       bits;
    end_cause_e        cause;
    logic              dropped;
  } burst_t;

  // INPUT
  logic ready;

  always_ff @(posedge clk) begin
    ready <= rst_n;
  end

  assign in.ready = ready;

  logic                  take;
  logic                  s1_valid;
  logic       [CH_W-1:0] s1_ch;
  kind_e                 s1_kind;
  oitem_e                s1_item;
  logic       [     1:0] s1_bits;
  logic                  s1_fade;
  logic                  s1_mismatch;
  end_cause_e            s1_cause;

  logic [IDX_W-1:0] s1_idx;

  assign take   = in.valid && ready;
  assign s1_idx = s1_ch[IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
    s1_ch       <= in.hdr.ch;
    s1_kind     <= in.hdr.kind;
    s1_item     <= in.item;
    s1_bits     <= in.bits;
    s1_fade     <= in.fade;
    s1_mismatch <= in.mismatch;
    s1_cause    <= in.cause;
  end

  // CONTEXT STORE
  // The store is read in the accept cycle. The item one ahead writes in the
  // same cycle, so its result is forwarded instead of the read data.
  logic            ctx_we;
  ctx_t            ctx_wdata;
  ctx_t            ctx_rdata;
  logic            fwd_valid;
  logic [CH_W-1:0] fwd_ch;
  ctx_t            fwd_ctx;
  ctx_t            ctx;

  rdm_ram_2p #(
      .DEPTH          (NUM_CH),
      .WIDTH          ($bits(ctx_t)),
      .ALLOW_COLLISION(1'b1)
  ) u_ctx (
      .clk    (clk),
      .wr_en  (ctx_we),
      .wr_addr(s1_idx),
      .wr_data(ctx_wdata),
      .rd_en  (take),
      .rd_addr(in.hdr.ch[IDX_W-1:0]),
      .rd_data(ctx_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
    end else begin
      fwd_valid <= ctx_we;
    end
    fwd_ch  <= s1_ch;
    fwd_ctx <= ctx_wdata;
  end

  assign ctx = (fwd_valid && fwd_ch == s1_ch) ? fwd_ctx : ctx_rdata;

  // CHANNEL FLAGS
  logic [    NUM_CH-1:0] burst_open;
  logic [    NUM_CH-1:0] burst_drop;
  logic [    NUM_CH-1:0] dropped;
  logic [PAGE_CNT_W-1:0] held       [NUM_CH];

  // FREE LIST AND POOL SIGNALS
  logic              alloc_valid;
  logic [PAGE_W-1:0] alloc_page;
  logic              alloc_take;
  logic              chain_valid;
  logic              splice_valid;
  logic              release_valid;
  logic [PAGE_W-1:0] release_page;
  logic [  CH_W-1:0] release_ch;
  logic              release_ready;
  logic              next_req;
  logic [PAGE_W-1:0] next_page;
  logic              next_gnt;
  logic              next_rvalid;
  logic [PAGE_W-1:0] next_rdata;
  // verilator lint_off UNUSEDSIGNAL
  logic [  PAGE_W:0] free_pages;  // read by the bound checker only
  // verilator lint_on UNUSEDSIGNAL
  logic              free_overflow;

  logic                     pool_we;
  logic       [POOL_AW-1:0] pool_waddr;
  pool_word_t               pool_wdata;
  logic                     pool_read;
  logic       [POOL_AW-1:0] pool_raddr;
  logic       [ POOL_W-1:0] pool_rdata;

  logic   burst_push;
  burst_t burst_entry;

  // PACKING
  logic                  is_data;
  logic                  st_open;
  logic                  st_drop;
  logic [PAGE_CNT_W-1:0] held_ch;
  logic [PAGE_CNT_W-1:0] quota_ch;
  logic [           3:0] symbol;
  logic [           3:0] word_offset;
  logic                  word_done;
  logic                  word_write;
  logic                  needs_page;
  logic                  can_take;
  logic                  do_drop;
  logic                  alloc_miss;
  ctx_t                  packed_ctx;
  logic [           2:0] quality_sum;

  assign is_data     = (s1_kind == KIND_DATA);
  assign st_open     = burst_open[s1_idx];
  assign st_drop     = burst_drop[s1_idx];
  assign held_ch     = held[s1_idx];
  assign quota_ch    = ctl.quota[s1_idx];
  assign symbol      = ctx.bits[SYMBOL_LSB+:SYMBOL_W];
  assign word_offset = 4'd1 + ctx.bits[WORD_LSB+:OFFSET_W];
  assign can_take    = (held_ch < quota_ch) && alloc_valid;
  assign alloc_miss  = (held_ch < quota_ch) && !alloc_valid;

  assign quality_sum = (ctx.quality == 3'd7) ? 3'd7 : ctx.quality + 3'(s1_mismatch);

  // A payload word is written when its sixteenth symbol arrives, or at CLOSE
  // when it holds at least one symbol.
  always_comb begin
    word_done  = 1'b0;
    word_write = 1'b0;
    packed_ctx = ctx;
    if (s1_item == OITEM_PAY) begin
      packed_ctx.data[2*symbol+:2] = s1_bits;
      packed_ctx.fade              = ctx.fade | s1_fade;
      packed_ctx.quality           = quality_sum;
      packed_ctx.bits              = ctx.bits + 16'd2;
      word_done                    = (symbol == 4'd15);
    end
    if (s1_valid && is_data && st_open) begin
      word_write = (s1_item == OITEM_PAY) ? word_done : (s1_item == OITEM_CLOSE && symbol != 4'd0);
    end
  end

  assign needs_page = word_write && (word_offset == 4'd0);

  always_comb begin
    ctx_we       = 1'b0;
    ctx_wdata    = packed_ctx;
    alloc_take   = 1'b0;
    chain_valid  = 1'b0;
    splice_valid = 1'b0;
    pool_we      = 1'b0;
    burst_push   = 1'b0;
    do_drop      = 1'b0;
    if (s1_valid && is_data) begin
      case (s1_item)
        OITEM_OPEN: begin
          if (!st_open && !st_drop) begin
            if (can_take) begin
              alloc_take      = 1'b1;
              ctx_we          = 1'b1;
              ctx_wdata       = '0;
              ctx_wdata.page  = alloc_page;
              ctx_wdata.first = alloc_page;
              ctx_wdata.pages = PAGE_CNT_W'(1);
            end else begin
              do_drop = 1'b1;
            end
          end
        end
        OITEM_PAY, OITEM_CLOSE: begin
          if (st_open) begin
            if (needs_page && !can_take) begin
              do_drop      = 1'b1;
              splice_valid = 1'b1;
            end else begin
              ctx_we  = 1'b1;
              pool_we = word_write;
              if (needs_page) begin
                alloc_take      = 1'b1;
                chain_valid     = 1'b1;
                ctx_wdata.page  = alloc_page;
                ctx_wdata.pages = ctx.pages + 1'b1;
              end
              if (word_write) begin
                ctx_wdata.data    = '0;
                ctx_wdata.fade    = 1'b0;
                ctx_wdata.quality = '0;
              end
              burst_push = (s1_item == OITEM_CLOSE);
            end
          end
        end
        default: ;
      endcase
    end
  end

  assign pool_waddr = {needs_page ? alloc_page : ctx.page, word_offset};
  always_comb begin
    pool_wdata.quality = packed_ctx.quality;
    pool_wdata.fade    = packed_ctx.fade;
    pool_wdata.data    = packed_ctx.data;
  end

  always_comb begin
    burst_entry         = '0;
    burst_entry.ch      = s1_ch;
    burst_entry.first   = ctx.first;
    burst_entry.bits    = ctx.bits;
    burst_entry.cause   = s1_cause;
    burst_entry.dropped = dropped[s1_idx];
  end

  // CHANNEL STATE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_open <= '0;
      burst_drop <= '0;
      dropped    <= '0;
    end else if (s1_valid) begin
      if (!is_data) begin
        burst_open[s1_idx] <= 1'b0;
        burst_drop[s1_idx] <= 1'b0;
      end else begin
        if (s1_item == OITEM_OPEN && !st_open && !st_drop) begin
          burst_open[s1_idx] <= !do_drop;
          burst_drop[s1_idx] <= do_drop;
        end
        if (s1_item == OITEM_PAY && do_drop) begin
          burst_open[s1_idx] <= 1'b0;
          burst_drop[s1_idx] <= 1'b1;
        end
        if (s1_item == OITEM_CLOSE) begin
          burst_open[s1_idx] <= 1'b0;
          burst_drop[s1_idx] <= 1'b0;
        end
        if (do_drop) begin
          dropped[s1_idx] <= 1'b1;
        end else if (burst_push) begin
          dropped[s1_idx] <= 1'b0;
        end
      end
    end
  end

  // PAGES HELD
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_held
    logic                  input_here;
    logic                  drain_here;
    logic [PAGE_CNT_W-1:0] input_sub;

    assign input_here = s1_valid && (s1_ch == CH_W'(ch));
    assign drain_here = release_valid && release_ready && (release_ch == CH_W'(ch));
    assign input_sub  = (input_here && splice_valid) ? ctx.pages : '0;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[ch] <= '0;
      end else begin
        held[ch] <= held[ch] + PAGE_CNT_W'(input_here && alloc_take) - input_sub -
                    PAGE_CNT_W'(drain_here);
      end
    end

    assign ctl.held[ch] = held[ch];
  end

  // FREE LIST
  rdm_out_free #(
      .PAGES      (PAGES),
      .CACHE_DEPTH(CACHE_DEPTH),
      .PAGE_CNT_W (PAGE_CNT_W)
  ) u_free (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_page   (alloc_page),
      .alloc_take   (alloc_take),
      .chain_valid  (chain_valid),
      .chain_from   (ctx.page),
      .chain_to     (alloc_page),
      .splice_valid (splice_valid),
      .splice_first (ctx.first),
      .splice_last  (ctx.page),
      .splice_pages (ctx.pages),
      .release_valid(release_valid),
      .release_page (release_page),
      .release_ready(release_ready),
      .next_req     (next_req),
      .next_page    (next_page),
      .next_gnt     (next_gnt),
      .next_rvalid  (next_rvalid),
      .next_rdata   (next_rdata),
      .free_pages   (free_pages),
      .overflow     (free_overflow)
  );

  // BURST QUEUE
  // Every queued burst holds at least one page, so the queue never holds more
  // entries than the pool has pages.
  logic                       burst_valid;
  logic [        BURST_W-1:0] burst_head;
  logic                       burst_pop;
  logic                       burst_overflow;
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(PAGES+4)-1:0] burst_count;  // read by the bound checker only
  // verilator lint_on UNUSEDSIGNAL

  rdm_out_fifo #(
      .DEPTH  (PAGES),
      .WIDTH  (BURST_W),
      .OUT_REG(1'b1)
  ) u_burst_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (burst_push),
      .push_data(burst_entry),
      .pop      (burst_pop),
      .out_valid(burst_valid),
      .out_data (burst_head),
      .count    (burst_count),
      .overflow (burst_overflow)
  );

  // PAGE POOL
  rdm_ram_1p #(
      .DEPTH  (POOL_WORDS),
      .WIDTH  (POOL_W),
      .OUT_REG(1'b1)
  ) u_pool (
      .clk  (clk),
      .en   (pool_we || pool_read),
      .we   (pool_we),
      .addr (pool_we ? pool_waddr : pool_raddr),
      .wdata(pool_wdata),
      .wmask('1),
      .rdata(pool_rdata)
  );

  // DRAIN
  logic pool_busy;
  logic drain_overflow;

  assign pool_busy = s1_valid && (s1_item == OITEM_PAY || s1_item == OITEM_CLOSE);

  rdm_out_drain #(
      .PAGES(PAGES)
  ) u_drain (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_valid  (burst_valid),
      .burst_data   (burst_head),
      .burst_pop    (burst_pop),
      .pool_busy    (pool_busy),
      .pool_read    (pool_read),
      .pool_addr    (pool_raddr),
      .pool_rdata   (pool_rdata),
      .release_valid(release_valid),
      .release_page (release_page),
      .release_ch   (release_ch),
      .release_ready(release_ready),
      .next_req     (next_req),
      .next_page    (next_page),
      .next_gnt     (next_gnt),
      .next_rvalid  (next_rvalid),
      .next_rdata   (next_rdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .deliver_valid(ctl.deliver_valid),
      .deliver_ch   (ctl.deliver_ch),
      .overflow     (drain_overflow)
  );

  // EVENTS TO CONTROL
  // Every CLOSE is reported, also that of a burst already dropped, because
  // FALSE_ALARMS counts bursts at their close whatever the sink does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctl.retire_valid <= 1'b0;
      ctl.drop_valid <= 1'b0;
      ctl.close_valid <= 1'b0;
      overflow.out_flag <= 1'b0;
    end else begin
      ctl.retire_valid <= s1_valid && !is_data;
      ctl.drop_valid <= do_drop;
      ctl.close_valid <= s1_valid && is_data && (s1_item == OITEM_CLOSE);
      overflow.out_flag <= (s1_valid && is_data && alloc_miss && (s1_item == OITEM_OPEN || needs_page)) ||
                           free_overflow || burst_overflow || drain_overflow;
    end
    ctl.retire_ch   <= s1_ch;
    ctl.drop_ch     <= s1_ch;
    ctl.close_ch    <= s1_ch;
    ctl.close_cause <= s1_cause;
  end

endmodule

// Page free list and link RAM of the output pool.
module rdm_out_free #(
    parameter  int unsigned PAGES       = 512,
    parameter  int unsigned CACHE_DEPTH = 52,
    parameter  int unsigned PAGE_CNT_W  = 10,
    localparam int unsigned PAGE_W      = $clog2(PAGES)
) (
    input logic clk,
    input logic rst_n,

    // allocation
    output logic              alloc_valid,
    output logic [PAGE_W-1:0] alloc_page,
    input  logic              alloc_take,

    // chain write from the input pipeline: link[chain_from] = chain_to
    input logic              chain_valid,
    input logic [PAGE_W-1:0] chain_from,
    input logic [PAGE_W-1:0] chain_to,

    // whole chain back to the free list on a drop
    input logic                  splice_valid,
    input logic [    PAGE_W-1:0] splice_first,
    input logic [    PAGE_W-1:0] splice_last,
    input logic [PAGE_CNT_W-1:0] splice_pages,

    // one drained page back to the free list
    input  logic              release_valid,
    input  logic [PAGE_W-1:0] release_page,
    output logic              release_ready,

    // next page of a queued burst
    input  logic              next_req,
    input  logic [PAGE_W-1:0] next_page,
    output logic              next_gnt,
    output logic              next_rvalid,
    output logic [PAGE_W-1:0] next_rdata,

    output logic [PAGE_W:0] free_pages,
    output logic            overflow
);

  localparam int unsigned CACHE_CNT_W = $clog2(CACHE_DEPTH + 4);

  // LINKED LIST STATE
  logic [  PAGE_W:0] fresh;  // pages never handed out since reset
  logic [PAGE_W-1:0] list_head;
  logic [PAGE_W-1:0] list_tail;
  logic [  PAGE_W:0] list_count;
  logic              chase;  // link[head] read issued last cycle, head not yet known
  logic              head_arrive;  // link[head] on the registered read data
  logic [PAGE_W-1:0] head;

  logic              link_wr_en;
  logic [PAGE_W-1:0] link_wr_addr;
  logic [PAGE_W-1:0] link_wr_data;
  logic              link_rd_en;
  logic [PAGE_W-1:0] link_rd_addr;
  logic [PAGE_W-1:0] link_rd_data;

  // CACHE REFILL
  logic                   cache_push;
  logic [     PAGE_W-1:0] cache_data;
  logic [CACHE_CNT_W-1:0] cache_count;
  logic                   cache_overflow;
  logic                   from_fresh;
  logic                   from_list;

  assign from_fresh = (cache_count < CACHE_CNT_W'(CACHE_DEPTH)) && (fresh != (PAGE_W + 1)'(PAGES));
  assign from_list  = (cache_count < CACHE_CNT_W'(CACHE_DEPTH)) && !from_fresh && !chase &&
                      (list_count != '0);
  assign cache_push = from_fresh || from_list;
  assign cache_data = from_fresh ? fresh[PAGE_W-1:0] : head;

  rdm_out_fifo #(
      .DEPTH(CACHE_DEPTH),
      .WIDTH(PAGE_W)
  ) u_cache (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cache_push),
      .push_data(cache_data),
      .pop      (alloc_take),
      .out_valid(alloc_valid),
      .out_data (alloc_page),
      .count    (cache_count),
      .overflow (cache_overflow)
  );

  // APPEND
  logic              append;
  logic [PAGE_W-1:0] append_first;
  logic [PAGE_W-1:0] append_last;
  logic [      31:0] append_pages;
  logic [  PAGE_W:0] count_after_pop;
  logic              chase_start;

  assign release_ready   = !splice_valid && !chain_valid;
  assign append          = splice_valid || (release_valid && release_ready);
  assign append_first    = splice_valid ? splice_first : release_page;
  assign append_last     = splice_valid ? splice_last : release_page;
  assign append_pages    = splice_valid ? 32'(splice_pages) : 32'd1;
  assign count_after_pop = list_count - (PAGE_W + 1)'(from_list);
  assign chase_start     = from_list && (list_count > (PAGE_W + 1)'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh       <= '0;
      list_count  <= '0;
      chase       <= 1'b0;
      head_arrive <= 1'b0;
    end else begin
      if (from_fresh) begin
        fresh <= fresh + 1'b1;
      end
      list_count  <= (PAGE_W + 1)'(32'(count_after_pop) + (append ? append_pages : 32'd0));
      chase       <= chase_start;
      head_arrive <= chase;
    end
  end

  // The link RAM output is registered, so a link read takes two cycles. The head is taken
  // from the read data in the cycle it arrives, which keeps the list at one page every
  // two cycles, and is held in list_head after that. An appended chain becomes the head
  // when the list runs empty in the same cycle.
  assign head = head_arrive ? link_rd_data : list_head;

  always_ff @(posedge clk) begin
    if (append && count_after_pop == '0) begin
      list_head <= append_first;
    end else if (head_arrive) begin
      list_head <= link_rd_data;
    end
    if (append) begin
      list_tail <= append_last;
    end
  end

  // LINK RAM PORTS
  always_comb begin
    link_wr_en   = 1'b0;
    link_wr_addr = chain_from;
    link_wr_data = chain_to;
    if (chain_valid) begin
      link_wr_en = 1'b1;
    end else if (append && count_after_pop != '0) begin
      link_wr_en   = 1'b1;
      link_wr_addr = list_tail;
      link_wr_data = append_first;
    end
  end

  assign link_rd_en   = chase_start || next_req;
  assign link_rd_addr = chase_start ? head : next_page;
  assign next_gnt     = next_req && !chase_start;

  logic [1:0] next_read_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_read_q <= '0;
    end else begin
      next_read_q <= {next_read_q[0], next_gnt};
    end
  end

  assign next_rvalid = next_read_q[1];
  assign next_rdata  = link_rd_data;

  rdm_ram_2p #(
      .DEPTH  (PAGES),
      .WIDTH  (PAGE_W),
      .OUT_REG(1'b1)
  ) u_link (
      .clk    (clk),
      .wr_en  (link_wr_en),
      .wr_addr(link_wr_addr),
      .wr_data(link_wr_data),
      .rd_en  (link_rd_en),
      .rd_addr(link_rd_addr),
      .rd_data(link_rd_data)
  );

  assign free_pages = ((PAGE_W + 1)'(PAGES) - fresh) + list_count + (PAGE_W + 1)'(cache_count);
  assign overflow   = cache_overflow;

endmodule

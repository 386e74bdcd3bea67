// Show-ahead queue on a two-port RAM with a two-entry output stage.
module rdm_out_fifo #(
  parameter int unsigned DEPTH = 16,
  parameter int unsigned WIDTH = 8,
  localparam int unsigned COUNT_W = $clog2(DEPTH + 4)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               push,
  input  logic [WIDTH-1:0]   push_data,
  input  logic               pop,
  output logic               out_valid,
  output logic [WIDTH-1:0]   out_data,
  output logic [COUNT_W-1:0] count,
  output logic               overflow
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // STATE
  logic [COUNT_W-1:0] mem_count;
  logic [ADDR_W-1:0]  wr_ptr;
  logic [ADDR_W-1:0]  rd_ptr;
  logic               rd_inflight;
  logic [1:0]         stage_count;
  logic [WIDTH-1:0]   stage0;
  logic [WIDTH-1:0]   stage1;
  logic [WIDTH-1:0]   ram_rdata;

  logic               do_pop;
  logic               direct;
  logic               ram_push;
  logic               rd_issue;
  logic [1:0]         after_pop;
  logic [1:0]         stage_next;

  // FLOW
  assign do_pop     = pop && (stage_count != 2'd0);
  assign after_pop  = stage_count - 2'(do_pop);
  assign direct     = push && (mem_count == '0) && !rd_inflight && (after_pop != 2'd2);
  assign ram_push   = push && !direct;
  assign stage_next = after_pop + 2'(rd_inflight) + 2'(direct);
  assign rd_issue   = (mem_count != '0) && (stage_next < 2'd2);
  assign overflow   = ram_push && (mem_count == COUNT_W'(DEPTH));

  function automatic logic [ADDR_W-1:0] next_ptr(logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_count   <= '0;
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      rd_inflight <= 1'b0;
      stage_count <= 2'd0;
    end else begin
      mem_count   <= mem_count + COUNT_W'(ram_push && !overflow) - COUNT_W'(rd_issue);
      rd_inflight <= rd_issue;
      stage_count <= stage_next;
      if (ram_push && !overflow) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (rd_issue) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
    end
  end

  // OUTPUT STAGE
  logic             arrive;
  logic [WIDTH-1:0] arrive_data;

  assign arrive      = rd_inflight || direct;
  assign arrive_data = rd_inflight ? ram_rdata : push_data;

  always_ff @(posedge clk) begin
    if (do_pop) begin
      stage0 <= (stage_count == 2'd2) ? stage1 : arrive_data;
      if (stage_count == 2'd2 && arrive) begin
        stage1 <= arrive_data;
      end
    end else if (arrive) begin
      if (stage_count == 2'd0) begin
        stage0 <= arrive_data;
      end else begin
        stage1 <= arrive_data;
      end
    end
  end

  assign out_valid = (stage_count != 2'd0);
  assign out_data  = stage0;
  assign count     = mem_count + COUNT_W'(rd_inflight) + COUNT_W'(stage_count);

  // STORAGE
  rdm_ram_2p #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
  ) u_ram (
    .clk    (clk),
    .wr_en  (ram_push && !overflow),
    .wr_addr(wr_ptr),
    .wr_data(push_data),
    .rd_en  (rd_issue),
    .rd_addr(rd_ptr),
    .rd_data(ram_rdata)
  );

endmodule

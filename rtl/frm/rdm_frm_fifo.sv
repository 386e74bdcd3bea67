// First-word-fall-through job queue held in a two-port RAM wrapper.
module rdm_frm_fifo #(
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 2)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    output logic               pop_valid,
    input  logic               pop_ready,
    output logic [  WIDTH-1:0] pop_data,
    output logic [COUNT_W-1:0] count,      // entries, the one on the output included
    output logic               overflow
);

  logic [ ADDR_W-1:0] write_ptr;
  logic [ ADDR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] stored;  // entries still in the RAM
  logic               write;
  logic               fetch;
  logic               pop;
  logic               full;

  assign full  = stored == COUNT_W'(DEPTH);
  assign write = push && !full;
  assign pop   = pop_valid && pop_ready;
  assign fetch = stored != '0 && (!pop_valid || pop);
  assign count = stored + COUNT_W'(pop_valid);

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      pop_valid <= 1'b0;
      overflow  <= 1'b0;
    end else begin
      overflow <= push && full;
      if (write) begin
        write_ptr <= (write_ptr == ADDR_W'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (fetch) begin
        read_ptr <= (read_ptr == ADDR_W'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
      end
      stored <= stored + COUNT_W'(write) - COUNT_W'(fetch);
      if (fetch) begin
        pop_valid <= 1'b1;
      end else if (pop) begin
        pop_valid <= 1'b0;
      end
    end
  end

  // STORAGE
  // The head entry is the RAM read register, which holds until the next fetch.
  rdm_ram_2p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .OUT_REG(1'b0)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_ptr),
      .wr_data(push_data),
      .rd_en  (fetch),
      .rd_addr(read_ptr),
      .rd_data(pop_data)
  );

endmodule

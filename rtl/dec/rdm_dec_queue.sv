// First-in first-out queue on a two-port RAM with a four-entry head buffer.
module rdm_dec_queue #(
    parameter  int unsigned DEPTH   = 32,
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,
    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    output logic             overflow
);

  // The RAM output is registered inside the wrapper, so a read returns two cycles later. Three
  // head entries keep one pop a cycle going, and a fourth keeps the pointers a power of two.
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_W = 2;

  // RAM POINTERS
  logic [ ADDR_W-1:0] write_ptr;
  logic [ ADDR_W-1:0] read_ptr;
  logic [COUNT_W-1:0] ram_count;
  logic               accept;
  logic               write;  // accepted last cycle, written now
  logic [  WIDTH-1:0] write_data;
  logic               read;
  logic [  WIDTH-1:0] read_data;

  // HEAD BUFFER
  logic [ WIDTH-1:0] head_mem                                          [HEAD_DEPTH];
  logic [HEAD_W-1:0] head_rd;
  logic [HEAD_W-1:0] head_wr;
  logic [  HEAD_W:0] head_count;
  logic [       1:0] read_pending;  // reads in flight, one bit a stage
  logic [  HEAD_W:0] head_reserved;
  logic              arrive;
  logic              take;

  function automatic logic [ADDR_W-1:0] next_ptr(input logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  // A pushed entry is registered before the RAM write, so it counts towards full at once but
  // is only readable after the write.
  assign full = (COUNT_W + 1)'(ram_count) + (COUNT_W + 1)'(write) == (COUNT_W + 1)'(DEPTH);
  assign accept = push && !full;
  assign overflow = push && full;
  assign head_reserved = head_count + (HEAD_W + 1)'(read_pending[0])
                       + (HEAD_W + 1)'(read_pending[1]);
  assign read = ram_count != '0 && head_reserved < (HEAD_W + 1)'(HEAD_DEPTH);
  assign arrive = read_pending[1];
  assign take = pop && head_valid;
  assign head_valid = head_count != '0;
  assign head_data = head_mem[head_rd];

  // STORAGE
  rdm_ram_2p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .OUT_REG(1'b1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_ptr),
      .wr_data(write_data),
      .rd_en  (read),
      .rd_addr(read_ptr),
      .rd_data(read_data)
  );

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write        <= 1'b0;
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= '0;
      head_rd      <= '0;
      head_wr      <= '0;
      head_count   <= '0;
    end else begin
      write <= accept;
      if (write) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (read) begin
        read_ptr <= next_ptr(read_ptr);
      end
      ram_count    <= ram_count + COUNT_W'(write) - COUNT_W'(read);
      read_pending <= {read_pending[0], read};

      if (arrive) begin
        head_wr <= head_wr + 1'b1;
      end
      if (take) begin
        head_rd <= head_rd + 1'b1;
      end
      head_count <= head_count + (HEAD_W + 1)'(arrive) - (HEAD_W + 1)'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      write_data <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (arrive) begin
      head_mem[head_wr] <= read_data;
    end
  end

endmodule

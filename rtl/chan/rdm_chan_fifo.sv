// First-in first-out queue in a two-port RAM with a three-entry prefetch stage.
module rdm_chan_fifo #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 64,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 4)
) (
    input logic clk,
    input logic rst_n,

    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    output logic             full,       // a push now is lost

    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    input  logic             pop,

    output logic [LEVEL_W-1:0] level  // entries held, prefetch included
);

  // RAM POINTERS
  logic [ADDR_W-1:0] write_ptr;
  logic [ADDR_W-1:0] read_ptr;
  logic [  ADDR_W:0] stored;  // entries in the RAM not yet read
  logic              ram_read;
  logic [ WIDTH-1:0] ram_data;
  logic              write;
  logic [  ADDR_W:0] stored_kept;
  logic [  ADDR_W:0] stored_read;

  assign full  = stored == (ADDR_W + 1)'(DEPTH);
  assign write = push && !full;

  // Both counts are ready before the late read decision picks one.
  assign stored_kept = stored + (ADDR_W + 1)'(write);
  assign stored_read = stored_kept - (ADDR_W + 1)'(1);

  rdm_ram_2p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .OUT_REG(1'b1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write),
      .wr_addr(write_ptr),
      .wr_data(push_data),
      .rd_en  (ram_read),
      .rd_addr(read_ptr),
      .rd_data(ram_data)
  );

  // PREFETCH
  logic             read_q1;
  logic             read_q2;  // RAM data arrives this cycle
  logic [      1:0] held;
  logic [      1:0] after_pop;
  logic [WIDTH-1:0] entry_0;
  logic [WIDTH-1:0] entry_1;
  logic [WIDTH-1:0] entry_2;
  logic             take;
  logic [      2:0] claimed;  // prefetch entries held or in flight

  assign take      = pop && head_valid;
  assign after_pop = held - 2'(take);
  assign claimed   = 3'(held) + 3'(read_q1) + 3'(read_q2);

  // Reads in flight count against the prefetch space, so the stage never overflows. The test
  // is made on flops with the pop applied last, because pop arrives late in the cycle.
  assign ram_read = (stored != '0) && ((claimed < 3'd3) || (take && claimed == 3'd3));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      stored    <= '0;
      read_q1   <= 1'b0;
      read_q2   <= 1'b0;
      held      <= '0;
    end else begin
      if (write) begin
        write_ptr <= (write_ptr == ADDR_W'(DEPTH - 1)) ? '0 : write_ptr + ADDR_W'(1);
      end
      if (ram_read) begin
        read_ptr <= (read_ptr == ADDR_W'(DEPTH - 1)) ? '0 : read_ptr + ADDR_W'(1);
      end
      stored  <= ram_read ? stored_read : stored_kept;
      read_q1 <= ram_read;
      read_q2 <= read_q1;
      held    <= after_pop + 2'(read_q2);
    end
  end

  // Entries shift towards entry_0 on a pop, and new data lands in the first free entry.
  always_ff @(posedge clk) begin
    if (take) begin
      entry_0 <= entry_1;
      entry_1 <= entry_2;
    end
    if (read_q2) begin
      unique case (after_pop)
        2'd0:    entry_0 <= ram_data;
        2'd1:    entry_1 <= ram_data;
        default: entry_2 <= ram_data;
      endcase
    end
  end

  assign head_valid = held != '0;
  assign head_data  = entry_0;
  assign level      = LEVEL_W'(stored) + LEVEL_W'(held) + LEVEL_W'(read_q1) + LEVEL_W'(read_q2);

endmodule

// Show-ahead queue on a two-port RAM with an output stage one slot deeper than the read latency.
module rdm_out_fifo #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8,
    parameter bit OUT_REG = 1'b0,  // register the RAM output, one more cycle of read latency
    localparam int unsigned COUNT_W = $clog2(DEPTH + 4)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               push,
    input  logic [  WIDTH-1:0] push_data,
    input  logic               pop,
    output logic               out_valid,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count,
    output logic               overflow
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LATENCY = OUT_REG ? 2 : 1;
  localparam int unsigned SLOTS = LATENCY + 1;

  // STATE
  // The output stage holds the oldest words in age order. A slot is taken when its word is
  // pushed straight in or when its RAM read is issued, and is ready once the word is there.
  logic [COUNT_W-1:0] mem_count;
  logic [ ADDR_W-1:0] wr_ptr;
  logic [ ADDR_W-1:0] rd_ptr;
  logic [LATENCY-1:0] rd_pipe;  // reads in flight, the oldest in the top bit
  logic [        1:0] stage_count;  // slots taken
  logic [  SLOTS-1:0] ready;
  logic [  WIDTH-1:0] slot                                                   [SLOTS];
  logic [  WIDTH-1:0] ram_rdata;

  logic       do_pop;
  logic       direct;
  logic       ram_push;
  logic       rd_issue;
  logic       ram_arrive;
  logic [1:0] after_pop;

  // FLOW
  // Words in the RAM are younger than every word in the stage, so a push goes straight to the
  // stage only while the RAM is empty, and a read takes the next free slot. With the output
  // register a push may also pass a read in flight, which lands in an older slot, because the
  // word would otherwise miss its cycle at the head. Without it a push waits behind the read,
  // so that one word at most lands in a cycle.
  assign do_pop = pop && ready[0];
  assign after_pop = stage_count - 2'(do_pop);
  assign ram_arrive = rd_pipe[LATENCY-1];
  assign direct     = push && (mem_count == '0) && (OUT_REG || rd_pipe == '0) && (after_pop < 2'(SLOTS));
  assign ram_push = push && !direct;
  assign rd_issue = (mem_count != '0) && (after_pop < 2'(SLOTS));
  assign overflow = ram_push && (mem_count == COUNT_W'(DEPTH));

  function automatic logic [ADDR_W-1:0] next_ptr(logic [ADDR_W-1:0] ptr);
    return (32'(ptr) == DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_count   <= '0;
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      rd_pipe     <= '0;
      stage_count <= 2'd0;
    end else begin
      mem_count   <= mem_count + COUNT_W'(ram_push && !overflow) - COUNT_W'(rd_issue);
      rd_pipe     <= LATENCY'({rd_pipe, rd_issue});
      stage_count <= after_pop + 2'(direct) + 2'(rd_issue);
      if (ram_push && !overflow) begin
        wr_ptr <= next_ptr(wr_ptr);
      end
      if (rd_issue) begin
        rd_ptr <= next_ptr(rd_ptr);
      end
    end
  end

  // OUTPUT STAGE
  // A read lands in the oldest slot still waiting, because reads return in issue order.
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] land;
  logic [SLOTS-1:0] ready_next;
  logic [WIDTH-1:0] slot_next  [SLOTS];

  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      waiting[index] = (2'(index) < stage_count) && !ready[index];
    end
    land = waiting & ~(waiting - 1'b1);
  end

  always_comb begin
    for (int index = 0; index < SLOTS; index++) begin
      ready_next[index] = ready[index] || (ram_arrive && land[index]);
      slot_next[index]  = (ram_arrive && land[index]) ? ram_rdata : slot[index];
    end
    if (do_pop) begin
      for (int index = 0; index < SLOTS - 1; index++) begin
        ready_next[index] = ready_next[index+1];
        slot_next[index]  = slot_next[index+1];
      end
      ready_next[SLOTS-1] = 1'b0;
    end
    for (int index = 0; index < SLOTS; index++) begin
      if (2'(index) == after_pop) begin
        ready_next[index] = direct;
        if (direct) begin
          slot_next[index] = push_data;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready <= '0;
    end else begin
      ready <= ready_next;
    end
  end

  always_ff @(posedge clk) begin
    slot <= slot_next;
  end

  assign out_valid = ready[0];
  assign out_data  = slot[0];
  assign count     = mem_count + COUNT_W'(stage_count);

  // STORAGE
  rdm_ram_2p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .OUT_REG(OUT_REG)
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

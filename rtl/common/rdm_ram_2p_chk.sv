// Assertions bound to every two-port RAM wrapper.
module rdm_ram_2p_chk #(
    parameter int unsigned DEPTH           = 64,
    parameter bit          ALLOW_COLLISION = 1'b0,
    parameter int unsigned ADDR_W          = 6
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  // Checks start at the second clock edge, because the enables are not reset until the first.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  // ADDRESS RANGE
  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en |-> 32'(wr_addr) < DEPTH)
  else $error("rdm_ram_2p: write address %0d past depth %0d", wr_addr, DEPTH);
  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en |-> 32'(rd_addr) < DEPTH)
  else $error("rdm_ram_2p: read address %0d past depth %0d", rd_addr, DEPTH);

  // READ DURING WRITE
  if (!ALLOW_COLLISION) begin : g_collision
    a_no_collision :
    assert property (@(posedge clk) disable iff (!armed) !(wr_en && rd_en && wr_addr == rd_addr))
    else $error("rdm_ram_2p: read of address %0d while it is written", rd_addr);
  end

endmodule

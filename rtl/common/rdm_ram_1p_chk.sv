// Assertions bound to every one-port RAM wrapper.
module rdm_ram_1p_chk #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned ADDR_W = 6
) (
    input logic              clk,
    input logic              en,
    input logic [ADDR_W-1:0] addr
);

  // Checks start at the second clock edge, because the enables are not reset until the first.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  a_addr_range :
  assert property (@(posedge clk) disable iff (!armed) en |-> 32'(addr) < DEPTH)
  else $error("rdm_ram_1p: address %0d past depth %0d", addr, DEPTH);

endmodule

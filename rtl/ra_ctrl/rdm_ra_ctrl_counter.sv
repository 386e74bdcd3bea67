// Wrapping 32-bit event counter with a host clear.
module rdm_ra_ctrl_counter #(
    parameter int unsigned INC_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,      // an increment in the clear cycle is kept
    input  logic [INC_W-1:0] increment,
    output logic [     31:0] count
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (clear) begin
      count <= 32'(increment);
    end else if (increment != '0) begin
      count <= count + 32'(increment);
    end
  end

endmodule

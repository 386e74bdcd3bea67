// Wrapping 32-bit event counter with a host clear, adding each increment a cycle late.
module rdm_ra_ctrl_counter #(
    parameter int unsigned INC_W = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,  // a step in the clear cycle is kept
    input  logic [INC_W-1:0] step,
    output logic [     31:0] count
);

  // The step is registered ahead of the adder, because the events arrive from the unit's inputs
  // late in the cycle. The count lags them by a cycle, so a read takes it in the second cycle of
  // its access phase. A clear also drops the registered increment, whose event came before it.
  logic [INC_W-1:0] increment;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      increment <= '0;
      count     <= '0;
    end else begin
      increment <= step;
      if (clear) begin
        count <= '0;
      end else if (increment != '0) begin
        count <= count + 32'(increment);
      end
    end
  end

endmodule

// Two-entry output queue, so that the sink's ready never reaches the pipeline enable.
module rdm_tim_outq
  import rdm_tim_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     push,
    input  tim_sym_t push_data,
    output logic     full,
    input  logic     pop,
    output logic     head_valid,
    output tim_sym_t head_data,
    output logic     overflow
);

  logic [1:0] count;
  tim_sym_t second;

  assign head_valid = count != 2'd0;
  assign full       = count == 2'd2;

  // OCCUPANCY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count    <= '0;
      overflow <= 1'b0;
    end else begin
      overflow <= push && full && !pop;
      if (push && !pop && !full) begin
        count <= count + 1'b1;
      end else if (pop && !push) begin
        count <= count - 1'b1;
      end
    end
  end

  // ENTRIES
  always_ff @(posedge clk) begin
    if (pop) begin
      head_data <= (count == 2'd2) ? second : push_data;
      if (push && count == 2'd2) begin
        second <= push_data;
      end
    end else if (push) begin
      if (count == 2'd0) begin
        head_data <= push_data;
      end else begin
        second <= push_data;
      end
    end
  end

endmodule

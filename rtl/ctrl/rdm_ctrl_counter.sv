// Event counter with a host clear, counting in bytes with registered carries.
module rdm_ctrl_counter (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,        // an event in the clear cycle is counted
    input  logic        event_valid,
    output logic [31:0] count
);

  localparam int unsigned BYTES = 4;

  function automatic logic [31:0] low_mask(int unsigned index);
    return (32'(1) << (index * 8)) - 1'b1;
  endfunction

  // Each byte adds a carry that was registered with the count before it, so
  // that a late event only starts a byte-long carry chain.
  logic [BYTES-1:1] carry;  // every byte below is all ones

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
      carry <= '0;
    end else if (clear) begin
      count <= 32'(event_valid);
      carry <= '0;
    end else if (event_valid) begin
      count[7:0] <= count[7:0] + 1'b1;
      for (int unsigned index = 1; index < BYTES; index++) begin
        count[index*8+:8] <= count[index*8+:8] + 8'(carry[index]);
        carry[index]      <= (count & low_mask(index)) == low_mask(index) - 1'b1;
      end
    end
  end

endmodule

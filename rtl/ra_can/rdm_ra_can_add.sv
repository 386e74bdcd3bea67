// Wide adder with a register on the carry between slices, for sums that may take several cycles.
module rdm_ra_can_add #(
    parameter int unsigned WIDTH   = 41,
    parameter int unsigned SLICE_W = 14
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum        // final SLICES cycles after the inputs last changed
);

  localparam int unsigned SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;

  logic carry[SLICES];

  // Slice s takes the carry that slice s - 1 registered a cycle earlier. With the inputs held
  // still, slice s is right from the (s + 1)-th cycle on, so the sum is right after SLICES cycles.
  assign carry[0] = carry_in;

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    localparam int unsigned LOW = s * SLICE_W;
    localparam int unsigned PART_W = WIDTH - LOW < SLICE_W ? WIDTH - LOW : SLICE_W;

    logic [PART_W-1:0] part_q;

    if (s + 1 < SLICES) begin : g_carry
      logic [PART_W:0] part;

      assign part = {1'b0, a[LOW+:PART_W]} + {1'b0, b[LOW+:PART_W]} + (PART_W + 1)'(carry[s]);

      always_ff @(posedge clk) begin
        carry[s+1] <= part[PART_W];
        part_q     <= part[PART_W-1:0];
      end
    end else begin : g_top
      always_ff @(posedge clk) part_q <= a[LOW+:PART_W] + b[LOW+:PART_W] + PART_W'(carry[s]);
    end

    assign sum[LOW+:PART_W] = part_q;
  end

endmodule

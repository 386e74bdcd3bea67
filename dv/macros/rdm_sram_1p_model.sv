// Behavioural one-port SRAM core shared by the macro models.
module rdm_sram_1p_model #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              men,
    input  logic              wen,
    input  logic              ren,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] din,
    input  logic [ WIDTH-1:0] bm,
    input  logic              bist_en,
    input  logic              dly,
    output logic [ WIDTH-1:0] dout
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] merged;

  assign merged = (mem[addr] & ~bm) | (din & bm);

  // The model has no BIST path, so any BIST access or a wrong delay tie gives unknown data.
  always_ff @(posedge clk) begin
    if (bist_en || !dly) begin
      dout <= 'x;
    end else if (men && wen) begin
      mem[addr] <= merged;
      if (ren) begin
        dout <= merged;
      end
    end else if (men && ren) begin
      dout <= mem[addr];
    end
  end

endmodule

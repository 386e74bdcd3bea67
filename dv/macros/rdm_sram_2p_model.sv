// Behavioural two-port SRAM core shared by the macro models.
module rdm_sram_2p_model #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              a_men,
    input  logic              a_wen,
    input  logic              a_ren,
    input  logic [ADDR_W-1:0] a_addr,
    input  logic [ WIDTH-1:0] a_din,
    input  logic [ WIDTH-1:0] a_bm,
    output logic [ WIDTH-1:0] a_dout,
    input  logic              b_men,
    input  logic              b_wen,
    input  logic              b_ren,
    input  logic [ADDR_W-1:0] b_addr,
    input  logic [ WIDTH-1:0] b_din,
    input  logic [ WIDTH-1:0] b_bm,
    output logic [ WIDTH-1:0] b_dout,
    input  logic              bist_en,
    input  logic              dly
);

  logic [WIDTH-1:0] mem       [DEPTH];
  logic             a_write;
  logic             b_write;
  logic             a_read;
  logic             b_read;
  logic             same_addr;

  assign a_write   = a_men && a_wen;
  assign b_write   = b_men && b_wen;
  assign a_read    = a_men && a_ren;
  assign b_read    = b_men && b_ren;
  assign same_addr = a_addr == b_addr;

  // Both ports are modelled on the A clock, because the wrappers tie A_CLK and B_CLK together.
  // An access that meets a write of the other port on the same word gives unknown data.
  always_ff @(posedge clk) begin
    if (bist_en || !dly) begin
      a_dout <= 'x;
      b_dout <= 'x;
    end else begin
      if (a_write && b_write && same_addr) begin
        mem[a_addr] <= 'x;
      end else begin
        if (a_write) begin
          mem[a_addr] <= (mem[a_addr] & ~a_bm) | (a_din & a_bm);
        end
        if (b_write) begin
          mem[b_addr] <= (mem[b_addr] & ~b_bm) | (b_din & b_bm);
        end
      end

      if (a_read) begin
        a_dout <= (b_write && same_addr) ? 'x : a_wen ? (mem[a_addr] & ~a_bm) | (a_din & a_bm) : mem[a_addr];
      end
      if (b_read) begin
        b_dout <= (a_write && same_addr) ? 'x : b_wen ? (mem[b_addr] & ~b_bm) | (b_din & b_bm) : mem[b_addr];
      end
    end
  end

endmodule

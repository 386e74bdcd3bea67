// Behavioural model of the RM_IHPSG13_1P_256x8_c3_bm_bist SRAM macro.
module RM_IHPSG13_1P_256x8_c3_bm_bist (
    input  logic         A_CLK,
    input  logic         A_MEN,
    input  logic         A_WEN,
    input  logic         A_REN,
    input  logic [7 : 0] A_ADDR,
    input  logic [7 : 0] A_DIN,
    input  logic         A_DLY,
    output logic [7 : 0] A_DOUT,
    input  logic [7 : 0] A_BM,
    input  logic         A_BIST_CLK,
    input  logic         A_BIST_EN,
    input  logic         A_BIST_MEN,
    input  logic         A_BIST_WEN,
    input  logic         A_BIST_REN,
    input  logic [7 : 0] A_BIST_ADDR,
    input  logic [7 : 0] A_BIST_DIN,
    input  logic [7 : 0] A_BIST_BM
);

  rdm_sram_1p_model #(
      .DEPTH(256),
      .WIDTH(8)
  ) u_core (
      .clk    (A_CLK),
      .men    (A_MEN),
      .wen    (A_WEN),
      .ren    (A_REN),
      .addr   (A_ADDR),
      .din    (A_DIN),
      .bm     (A_BM),
      .bist_en(A_BIST_EN),
      .dly    (A_DLY),
      .dout   (A_DOUT)
  );

endmodule

// Detector's matched filter and differential products, laid out alone.
module rdm_ra_det_mf_wrap
  import rdm_ra_det_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          in_valid,
    input  logic                          in_last,
    input  logic signed [        X_W-1:0] in_i,
    input  logic signed [        X_W-1:0] in_q,
    output logic                          wr_en,
    output logic        [WORD_ADDR_W-1:0] wr_addr,
    output logic        [     WORD_W-1:0] wr_data,
    output logic                          written
);

  rdm_ra_det_mf u_mf (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_valid(in_valid),
      .in_last (in_last),
      .in_i    (in_i),
      .in_q    (in_q),
      .wr_en   (wr_en),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .written (written)
  );

endmodule

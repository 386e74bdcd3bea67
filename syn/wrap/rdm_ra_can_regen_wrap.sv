// Canceller's regeneration and subtraction, laid out alone.
module rdm_ra_can_regen_wrap
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        start,
    input  logic        [    POS_W-1:0] tau,
    input  logic        [SYM_CNT_W-1:0] burst_len,
    input  logic        [  FS_ADDR_W:0] frame_len,
    input  logic        [    POS_W-1:0] rho,
    input  logic signed [   FREQ_W-1:0] freq,
    output logic                        done,
    output logic        [FS_ADDR_W-1:0] span_lo,
    output logic        [FS_ADDR_W-1:0] span_hi,

    input  logic                     c_valid,
    output logic                     c_ready,
    input  logic signed [GAIN_W-1:0] c_re,
    input  logic signed [GAIN_W-1:0] c_im,

    output logic                 rd_en,
    output logic [FS_ADDR_W-1:0] rd_addr,
    input  logic [FS_WORD_W-1:0] rd_data,
    output logic                 wr_en,
    output logic [FS_ADDR_W-1:0] wr_addr,
    output logic [FS_WORD_W-1:0] wr_data,
    output logic                 sat_event
);

  rdm_ra_can_regen u_regen (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .tau      (tau),
      .burst_len(burst_len),
      .frame_len(frame_len),
      .rho      (rho),
      .freq     (freq),
      .done     (done),
      .span_lo  (span_lo),
      .span_hi  (span_hi),
      .c_valid  (c_valid),
      .c_ready  (c_ready),
      .c_re     (c_re),
      .c_im     (c_im),
      .rd_en    (rd_en),
      .rd_addr  (rd_addr),
      .rd_data  (rd_data),
      .wr_en    (wr_en),
      .wr_addr  (wr_addr),
      .wr_data  (wr_data),
      .sat_event(sat_event)
  );

endmodule

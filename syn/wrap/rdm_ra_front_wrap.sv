// Burst front end, as the canceller uses it, laid out alone.
module rdm_ra_front_wrap
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::FE_W;
  import rdm_ra_can_pkg::SYM_CNT_W;
(
    input logic clk,
    input logic rst_n,

    input  logic                        req_valid,
    output logic                        req_ready,
    input  logic        [    POS_W-1:0] req_pos,
    input  logic signed [   FREQ_W-1:0] req_freq,
    input  logic        [SYM_CNT_W-1:0] req_first,
    input  logic        [SYM_CNT_W-1:0] req_count,

    output logic                         fs_rd_en,
    output logic signed [FS_SADDR_W-1:0] fs_rd_addr,
    input  logic        [ FS_WORD_W-1:0] fs_rd_data,

    output logic                        out_valid,
    output logic        [SYM_CNT_W-1:0] out_index,
    output logic signed [     FE_W-1:0] out_i,
    output logic signed [     FE_W-1:0] out_q,
    output logic                        done
);

  rdm_ra_front u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req_pos   (req_pos),
      .req_freq  (req_freq),
      .req_first (req_first),
      .req_count (req_count),
      .fs_rd_en  (fs_rd_en),
      .fs_rd_addr(fs_rd_addr),
      .fs_rd_data(fs_rd_data),
      .out_valid (out_valid),
      .out_index (out_index),
      .out_i     (out_i),
      .out_q     (out_q),
      .done      (done)
  );

endmodule

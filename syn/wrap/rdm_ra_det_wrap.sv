// Detector with its interfaces brought out as flat ports for layout.
module rdm_ra_det_wrap
  import rdm_ra_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // SLOT VISITS
    input  logic                   visit_valid,
    output logic                   visit_ready,
    input  logic    [   CAR_W-1:0] visit_car,
    input  logic    [  SLOT_W-1:0] visit_slot,
    input  ra_cfg_t                visit_cfg,
    output logic                   visit_done,
    output logic    [         1:0] visit_count,
    output cand_t   [CAND_MAX-1:0] visit_cand,

    // FRAME STORE
    output logic                         fs_rd_en,
    output logic signed [FS_SADDR_W-1:0] fs_rd_addr,
    input  logic        [ FS_WORD_W-1:0] fs_rd_data,
    output logic                         fs_wr_en,
    output logic        [ FS_ADDR_W-1:0] fs_wr_addr,
    output logic        [ FS_WORD_W-1:0] fs_wr_data
);

  rdm_ra_visit_if visit_link ();
  rdm_ra_fs_if fs_link ();

  assign visit_link.valid = visit_valid;
  assign visit_ready      = visit_link.ready;
  assign visit_link.car   = visit_car;
  assign visit_link.slot  = visit_slot;
  assign visit_link.cfg   = visit_cfg;
  assign visit_done       = visit_link.done;
  assign visit_count      = visit_link.count;

  for (genvar k = 0; k < CAND_MAX; k++) begin : g_cand
    assign visit_cand[k] = visit_link.cand[k];
  end

  assign fs_rd_en        = fs_link.rd_en;
  assign fs_rd_addr      = fs_link.rd_addr;
  assign fs_link.rd_data = fs_rd_data;
  assign fs_wr_en        = fs_link.wr_en;
  assign fs_wr_addr      = fs_link.wr_addr;
  assign fs_wr_data      = fs_link.wr_data;

  rdm_ra_det u_det (
      .clk  (clk),
      .rst_n(rst_n),
      .visit(visit_link.det),
      .fs   (fs_link.user)
  );

endmodule

// Burst demodulator with its interfaces brought out as flat ports for layout.
module rdm_ra_dem_wrap
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COMMANDS FROM SEQUENCER
    input  logic                cmd_valid,
    output logic                cmd_ready,
    input  logic    [CAR_W-1:0] cmd_car,
    input  cand_t               cmd_cand,
    input  ra_cfg_t             cmd_cfg,
    output logic                cmd_done,

    // FRAME STORE
    output logic                         fs_rd_en,
    output logic signed [FS_SADDR_W-1:0] fs_rd_addr,
    input  logic        [ FS_WORD_W-1:0] fs_rd_data,
    output logic                         fs_wr_en,
    output logic        [ FS_ADDR_W-1:0] fs_wr_addr,
    output logic        [ FS_WORD_W-1:0] fs_wr_data,

    // JOBS TO DECODER
    output logic             dec_valid,
    input  logic             dec_ready,
    output item_hdr_t        dec_hdr,
    output job_e             dec_job,
    output logic             dec_half,
    output logic       [4:0] dec_rows,
    output logic       [4:0] dec_cols,
    output end_cause_e       dec_cause,

    // DEINTERLEAVER READ
    input  logic             dil_en,
    input  logic [ CH_W-1:0] dil_ch,
    input  logic             dil_half,
    input  logic [      3:0] dil_row,
    input  logic [      3:0] dil_col,
    output logic [DIL_W-1:0] dil_data
);

  rdm_ra_dem_if cmd_link ();
  rdm_ra_fs_if fs_link ();
  rdm_frm_dec_if dec_link ();
  rdm_dil_rd_if dil_link ();

  // COMMANDS
  assign cmd_link.valid = cmd_valid;
  assign cmd_ready      = cmd_link.ready;
  assign cmd_link.car   = cmd_car;
  assign cmd_link.cand  = cmd_cand;
  assign cmd_link.cfg   = cmd_cfg;
  assign cmd_done       = cmd_link.done;

  // FRAME STORE
  assign fs_rd_en        = fs_link.rd_en;
  assign fs_rd_addr      = fs_link.rd_addr;
  assign fs_link.rd_data = fs_rd_data;
  assign fs_wr_en        = fs_link.wr_en;
  assign fs_wr_addr      = fs_link.wr_addr;
  assign fs_wr_data      = fs_link.wr_data;

  // DECODER
  assign dec_valid      = dec_link.valid;
  assign dec_link.ready = dec_ready;
  assign dec_hdr        = dec_link.hdr;
  assign dec_job        = dec_link.job;
  assign dec_half       = dec_link.half;
  assign dec_rows       = dec_link.rows;
  assign dec_cols       = dec_link.cols;
  assign dec_cause      = dec_link.cause;
  assign dil_link.en    = dil_en;
  assign dil_link.ch    = dil_ch;
  assign dil_link.half  = dil_half;
  assign dil_link.row   = dil_row;
  assign dil_link.col   = dil_col;
  assign dil_data       = dil_link.data;

  rdm_ra_dem u_dem (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (cmd_link.dem),
      .fs   (fs_link.user),
      .dec  (dec_link.source),
      .dil  (dil_link.owner)
  );

endmodule

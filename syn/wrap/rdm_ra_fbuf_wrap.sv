// Frame store with its interfaces brought out as flat ports for layout.
module rdm_ra_fbuf_wrap
  import rdm_ra_pkg::*;
#(
    parameter int unsigned NUM_CAR = 4
) (
    input logic clk,
    input logic rst_n,

    // COLLECTOR WRITES
    input logic                 wr_valid,
    input logic [    CAR_W-1:0] wr_car,
    input logic                 wr_bank,
    input logic [FS_ADDR_W-1:0] wr_addr,
    input logic [FS_WORD_W-1:0] wr_data,

    // SIC BANK SELECT
    input logic [  CAR_W-1:0] sel_car,
    input logic               sel_bank,
    input logic [FS_ADDR_W:0] sel_length,
    input logic [        1:0] sel_user,

    // DETECTOR PORT
    input  logic                         det_rd_en,
    input  logic signed [FS_SADDR_W-1:0] det_rd_addr,
    output logic        [ FS_WORD_W-1:0] det_rd_data,
    input  logic                         det_wr_en,
    input  logic        [ FS_ADDR_W-1:0] det_wr_addr,
    input  logic        [ FS_WORD_W-1:0] det_wr_data,

    // DEMODULATOR PORT
    input  logic                         dem_rd_en,
    input  logic signed [FS_SADDR_W-1:0] dem_rd_addr,
    output logic        [ FS_WORD_W-1:0] dem_rd_data,
    input  logic                         dem_wr_en,
    input  logic        [ FS_ADDR_W-1:0] dem_wr_addr,
    input  logic        [ FS_WORD_W-1:0] dem_wr_data,

    // CANCELLER PORT
    input  logic                         can_rd_en,
    input  logic signed [FS_SADDR_W-1:0] can_rd_addr,
    output logic        [ FS_WORD_W-1:0] can_rd_data,
    input  logic                         can_wr_en,
    input  logic        [ FS_ADDR_W-1:0] can_wr_addr,
    input  logic        [ FS_WORD_W-1:0] can_wr_data
);

  rdm_ra_wr_if wr_link ();
  rdm_ra_fs_sel_if sel_link ();
  rdm_ra_fs_if det_link ();
  rdm_ra_fs_if dem_link ();
  rdm_ra_fs_if can_link ();

  // WRITES AND SELECT
  assign wr_link.valid   = wr_valid;
  assign wr_link.car     = wr_car;
  assign wr_link.bank    = wr_bank;
  assign wr_link.addr    = wr_addr;
  assign wr_link.data    = wr_data;
  assign sel_link.car    = sel_car;
  assign sel_link.bank   = sel_bank;
  assign sel_link.length = sel_length;
  assign sel_link.user   = sel_user;

  // SIC PORTS
  assign det_link.rd_en   = det_rd_en;
  assign det_link.rd_addr = det_rd_addr;
  assign det_rd_data      = det_link.rd_data;
  assign det_link.wr_en   = det_wr_en;
  assign det_link.wr_addr = det_wr_addr;
  assign det_link.wr_data = det_wr_data;
  assign dem_link.rd_en   = dem_rd_en;
  assign dem_link.rd_addr = dem_rd_addr;
  assign dem_rd_data      = dem_link.rd_data;
  assign dem_link.wr_en   = dem_wr_en;
  assign dem_link.wr_addr = dem_wr_addr;
  assign dem_link.wr_data = dem_wr_data;
  assign can_link.rd_en   = can_rd_en;
  assign can_link.rd_addr = can_rd_addr;
  assign can_rd_data      = can_link.rd_data;
  assign can_link.wr_en   = can_wr_en;
  assign can_link.wr_addr = can_wr_addr;
  assign can_link.wr_data = can_wr_data;

  rdm_ra_fbuf #(
      .NUM_CAR(NUM_CAR)
  ) u_fbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .wr   (wr_link.fbuf),
      .sel  (sel_link.fbuf),
      .det  (det_link.store),
      .dem  (dem_link.store),
      .can  (can_link.store)
  );

endmodule

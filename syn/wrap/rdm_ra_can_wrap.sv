// Canceller with its interfaces brought out as flat ports for layout.
module rdm_ra_can_wrap
  import rdm_ra_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CAR_W-1:0] car,

    // COMMANDS
    input  logic                    cmd_valid,
    output logic                    cmd_ready,
    input  logic    [   SLOT_W-1:0] cmd_slot,
    input  logic                    cmd_twin_valid,
    input  logic    [   SLOT_W-1:0] cmd_twin_slot,
    input  cand_t                   cmd_cand,
    input  ra_cfg_t                 cmd_cfg,
    input  logic    [PAYLOAD_W-1:0] cmd_bits,
    output logic                    cmd_done,
    output logic                    cmd_touch_prev,
    output logic                    cmd_touch_next,
    output logic                    cmd_twin_touch_prev,
    output logic                    cmd_twin_touch_next,
    output cand_t                   cmd_refined,

    // FRAME STORE
    output logic                         fs_rd_en,
    output logic signed [FS_SADDR_W-1:0] fs_rd_addr,
    input  logic        [ FS_WORD_W-1:0] fs_rd_data,
    output logic                         fs_wr_en,
    output logic        [ FS_ADDR_W-1:0] fs_wr_addr,
    output logic        [ FS_WORD_W-1:0] fs_wr_data,

    // COUNTER EVENTS
    output logic             evt_cancel_valid,
    output logic [CAR_W-1:0] evt_cancel_car,
    output logic             evt_sub_sat_valid,
    output logic [CAR_W-1:0] evt_sub_sat_car
);

  rdm_ra_can_if cmd_link ();
  rdm_ra_fs_if fs_link ();
  rdm_ra_evt_if evt_link ();

  // COMMANDS
  assign cmd_link.valid      = cmd_valid;
  assign cmd_ready           = cmd_link.ready;
  assign cmd_link.slot       = cmd_slot;
  assign cmd_link.twin_valid = cmd_twin_valid;
  assign cmd_link.twin_slot  = cmd_twin_slot;
  assign cmd_link.cand       = cmd_cand;
  assign cmd_link.cfg        = cmd_cfg;
  assign cmd_link.bits       = cmd_bits;
  assign cmd_done            = cmd_link.done;
  assign cmd_touch_prev      = cmd_link.touch_prev;
  assign cmd_touch_next      = cmd_link.touch_next;
  assign cmd_twin_touch_prev = cmd_link.twin_touch_prev;
  assign cmd_twin_touch_next = cmd_link.twin_touch_next;
  assign cmd_refined         = cmd_link.refined;

  // FRAME STORE
  assign fs_rd_en        = fs_link.rd_en;
  assign fs_rd_addr      = fs_link.rd_addr;
  assign fs_link.rd_data = fs_rd_data;
  assign fs_wr_en        = fs_link.wr_en;
  assign fs_wr_addr      = fs_link.wr_addr;
  assign fs_wr_data      = fs_link.wr_data;

  // EVENTS
  assign evt_cancel_valid  = evt_link.cancel_valid;
  assign evt_cancel_car    = evt_link.cancel_car;
  assign evt_sub_sat_valid = evt_link.sub_sat_valid;
  assign evt_sub_sat_car   = evt_link.sub_sat_car;

  rdm_ra_can u_can (
      .clk  (clk),
      .rst_n(rst_n),
      .car  (car),
      .cmd  (cmd_link.can),
      .fs   (fs_link.user),
      .evt  (evt_link.can)
  );

endmodule

// Frame collector with its interfaces brought out as flat ports for layout.
module rdm_ra_fcol_wrap
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
#(
    parameter int unsigned NUM_CAR = 4
) (
    input logic clk,
    input logic rst_n,

    // FROM CHANNELIZER
    input  logic                     in_valid,
    output logic                     in_ready,
    input  item_hdr_t                in_hdr,
    input  logic signed [SAMP_W-1:0] in_i,
    input  logic signed [SAMP_W-1:0] in_q,

    // FRAME MARKS
    input logic               mark_valid,
    input logic [COUNT_W-1:0] mark_stamp,
    input logic [COUNT_W-1:0] mark_count,

    // ACTIVE SETS
    input  ra_cfg_t [NUM_CAR-1:0]              cfg_set,
    input  logic    [NUM_CAR-1:0]              cfg_retune,
    input  logic    [NUM_CAR-1:0]              cfg_flush,
    output logic    [NUM_CAR-1:0]              cfg_collecting,
    output logic    [NUM_CAR-1:0]              cfg_in_collection,
    output logic    [NUM_CAR-1:0][COUNT_W-1:0] cfg_last_stamp,

    // TO FRAME STORE
    output logic                 wr_valid,
    output logic [    CAR_W-1:0] wr_car,
    output logic                 wr_bank,
    output logic [FS_ADDR_W-1:0] wr_addr,
    output logic [FS_WORD_W-1:0] wr_data,

    // BANK HAND-OVER
    output logic    [NUM_CAR-1:0]                  frame_done,
    output logic    [NUM_CAR-1:0]                  frame_done_bank,
    output logic    [NUM_CAR-1:0][FRAME_NUM_W-1:0] frame_done_number,
    output ra_cfg_t [NUM_CAR-1:0]                  frame_done_cfg,
    input  logic    [NUM_CAR-1:0]                  frame_release_bank,
    input  logic    [NUM_CAR-1:0]                  frame_release_which,

    // COUNTER EVENTS
    output logic                            evt_drop_valid,
    output logic          [      CAR_W-1:0] evt_drop_car,
    output frame_status_e                   evt_drop_status,
    output logic          [FRAME_NUM_W-1:0] evt_drop_number,
    output logic                            evt_store_sat_valid,
    output logic          [      CAR_W-1:0] evt_store_sat_car
);

  rdm_chan_pwr_if in_link ();
  rdm_ra_mark_if mark_link ();
  rdm_ra_cfg_if #(.NUM_CAR(NUM_CAR)) cfg_link ();
  rdm_ra_wr_if wr_link ();
  rdm_ra_frame_if #(.NUM_CAR(NUM_CAR)) frame_link ();
  rdm_ra_evt_if evt_link ();

  // INPUTS
  assign in_link.valid     = in_valid;
  assign in_link.hdr       = in_hdr;
  assign in_link.i         = in_i;
  assign in_link.q         = in_q;
  assign in_ready          = in_link.ready;
  assign mark_link.valid   = mark_valid;
  assign mark_link.stamp   = mark_stamp;
  assign mark_link.count   = mark_count;
  assign cfg_link.retune   = cfg_retune;
  assign cfg_link.flush    = cfg_flush;
  assign cfg_collecting    = cfg_link.collecting;
  assign cfg_in_collection = cfg_link.in_collection;

  // STORE WRITES
  assign wr_valid = wr_link.valid;
  assign wr_car   = wr_link.car;
  assign wr_bank  = wr_link.bank;
  assign wr_addr  = wr_link.addr;
  assign wr_data  = wr_link.data;

  // HAND-OVER
  assign frame_done               = frame_link.done;
  assign frame_done_bank          = frame_link.done_bank;
  assign frame_link.release_bank  = frame_release_bank;
  assign frame_link.release_which = frame_release_which;

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_car
    assign cfg_link.cfg[c]      = cfg_set[c];
    assign cfg_last_stamp[c]    = cfg_link.last_stamp[c];
    assign frame_done_number[c] = frame_link.done_number[c];
    assign frame_done_cfg[c]    = frame_link.done_cfg[c];
  end

  // EVENTS
  assign evt_drop_valid      = evt_link.drop_valid;
  assign evt_drop_car        = evt_link.drop_car;
  assign evt_drop_status     = evt_link.drop_status;
  assign evt_drop_number     = evt_link.drop_number;
  assign evt_store_sat_valid = evt_link.store_sat_valid;
  assign evt_store_sat_car   = evt_link.store_sat_car;

  rdm_ra_fcol #(
      .NUM_CAR(NUM_CAR)
  ) u_fcol (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_link.sink),
      .mark (mark_link.fcol),
      .cfg  (cfg_link.fcol),
      .wr   (wr_link.fcol),
      .frame(frame_link.fcol),
      .evt  (evt_link.fcol)
  );

endmodule

// Burst framer with its interfaces brought out as flat ports for layout.
module rdm_frm_wrap
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic clk,
    input logic rst_n,

    // FROM DETECTOR
    input  logic                     in_valid,
    output logic                     in_ready,
    input  item_hdr_t                in_hdr,
    input  logic signed [SOFT_W-1:0] in_soft_i,
    input  logic signed [SOFT_W-1:0] in_soft_q,
    input  logic                     in_present,

    // JOBS TO DECODER
    output logic             out_valid,
    input  logic             out_ready,
    output item_hdr_t        out_hdr,
    output job_e             out_job,
    output logic             out_half,
    output logic       [4:0] out_rows,
    output logic       [4:0] out_cols,
    output end_cause_e       out_cause,

    // DEINTERLEAVER READ
    input  logic             dil_en,
    input  logic [ CH_W-1:0] dil_ch,
    input  logic             dil_half,
    input  logic [      3:0] dil_row,
    input  logic [      3:0] dil_col,
    output logic [DIL_W-1:0] dil_data,

    // BURST STATE TO TIMING RECOVERY
    output logic [NUM_CH-1:0]      fb_epoch,
    output logic [NUM_CH-1:0][7:0] fb_consumed,
    output logic [NUM_CH-1:0][7:0] fb_history,

    // PARK HANDSHAKE
    input  logic [ NUM_CH-1:0]              park_req,
    input  logic [ NUM_CH-1:0][STAMP_W-1:0] park_commit_stamp,
    output logic                            park_report_valid,
    output logic [   CH_W-1:0]              park_report_ch,
    output logic [STAMP_W-1:0]              park_report_stamp,

    // FADE EVENTS
    output logic            evt_fade_onset,
    output logic [CH_W-1:0] evt_fade_ch,

    // SHADOW READ
    output logic            shadow_req,
    output logic [CH_W-1:0] shadow_ch,
    output logic [     3:0] shadow_word,
    input  logic            shadow_gnt,
    input  logic            shadow_rvalid,
    input  logic [    31:0] shadow_rdata,

    output logic overflow
);

  rdm_ddet_frm_if in_link ();
  rdm_frm_dec_if out_link ();
  rdm_dil_rd_if dil_link ();
  rdm_burst_fb_if #(.NUM_CH(NUM_CH)) fb_link ();
  rdm_park_if #(.NUM_CH(NUM_CH)) park_link ();
  rdm_frm_evt_if evt_link ();
  rdm_shadow_rd_if shadow_link ();
  rdm_overflow_if overflow_link ();

  assign in_link.valid   = in_valid;
  assign in_link.hdr     = in_hdr;
  assign in_link.soft_i  = in_soft_i;
  assign in_link.soft_q  = in_soft_q;
  assign in_link.present = in_present;
  assign in_ready        = in_link.ready;

  assign out_valid      = out_link.valid;
  assign out_hdr        = out_link.hdr;
  assign out_job        = out_link.job;
  assign out_half       = out_link.half;
  assign out_rows       = out_link.rows;
  assign out_cols       = out_link.cols;
  assign out_cause      = out_link.cause;
  assign out_link.ready = out_ready;

  assign dil_link.en   = dil_en;
  assign dil_link.ch   = dil_ch;
  assign dil_link.half = dil_half;
  assign dil_link.row  = dil_row;
  assign dil_link.col  = dil_col;
  assign dil_data      = dil_link.data;

  assign park_link.req     = park_req;
  assign park_report_valid = park_link.report_valid;
  assign park_report_ch    = park_link.report_ch;
  assign park_report_stamp = park_link.report_stamp;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    assign fb_epoch[c]               = fb_link.epoch[c];
    assign fb_consumed[c]            = fb_link.consumed[c];
    assign fb_history[c]             = fb_link.history[c];
    assign park_link.commit_stamp[c] = park_commit_stamp[c];
  end

  assign evt_fade_onset = evt_link.fade_onset;
  assign evt_fade_ch    = evt_link.fade_ch;

  assign shadow_req         = shadow_link.req;
  assign shadow_ch          = shadow_link.ch;
  assign shadow_word        = shadow_link.word;
  assign shadow_link.gnt    = shadow_gnt;
  assign shadow_link.rvalid = shadow_rvalid;
  assign shadow_link.rdata  = shadow_rdata;

  rdm_frm #(
      .NUM_CH(NUM_CH)
  ) u_frm (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_link.sink),
      .out     (out_link.source),
      .dil     (dil_link.owner),
      .fb      (fb_link.framer),
      .park    (park_link.framer),
      .evt     (evt_link.framer),
      .shadow  (shadow_link.client),
      .overflow(overflow_link.frm)
  );

  assign overflow = overflow_link.frm_flag;

endmodule

// Timing recovery with its interfaces brought out as flat ports for layout.
module rdm_tim_wrap
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic clk,
    input logic rst_n,

    // FROM POWER DETECTOR
    input  logic                      in_valid,
    output logic                      in_ready,
    input  item_hdr_t                 in_hdr,
    input  logic signed [ SAMP_W-1:0] in_i,
    input  logic signed [ SAMP_W-1:0] in_q,
    input  logic                      in_present,
    input  logic        [LEVEL_W-1:0] in_level,

    // TO DETECTOR
    output logic                      out_valid,
    input  logic                      out_ready,
    output item_hdr_t                 out_hdr,
    output logic signed [  ISI_W-1:0] out_xm_i,
    output logic signed [  ISI_W-1:0] out_xm_q,
    output logic signed [  ISI_W-1:0] out_xp_i,
    output logic signed [  ISI_W-1:0] out_xp_q,
    output logic                      out_present,
    output logic        [LEVEL_W-1:0] out_level,
    output logic                      out_track,

    // BURST STATE FROM FRAMER
    input logic [NUM_CH-1:0]      fb_epoch,
    input logic [NUM_CH-1:0][7:0] fb_consumed,
    input logic [NUM_CH-1:0][7:0] fb_history,

    // SHADOW READ
    output logic            shadow_req,
    output logic [CH_W-1:0] shadow_ch,
    output logic [     3:0] shadow_word,
    input  logic            shadow_gnt,
    input  logic            shadow_rvalid,
    input  logic [    31:0] shadow_rdata,

    output logic overflow
);

  rdm_pwr_tim_if in_link ();
  rdm_tim_ddet_if out_link ();
  rdm_burst_fb_if #(.NUM_CH(NUM_CH)) fb_link ();
  rdm_shadow_rd_if shadow_link ();
  rdm_overflow_if overflow_link ();

  assign in_link.valid   = in_valid;
  assign in_link.hdr     = in_hdr;
  assign in_link.i       = in_i;
  assign in_link.q       = in_q;
  assign in_link.present = in_present;
  assign in_link.level   = in_level;
  assign in_ready        = in_link.ready;

  assign out_valid      = out_link.valid;
  assign out_hdr        = out_link.hdr;
  assign out_xm_i       = out_link.xm_i;
  assign out_xm_q       = out_link.xm_q;
  assign out_xp_i       = out_link.xp_i;
  assign out_xp_q       = out_link.xp_q;
  assign out_present    = out_link.present;
  assign out_level      = out_link.level;
  assign out_track      = out_link.track;
  assign out_link.ready = out_ready;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_fb
    assign fb_link.epoch[c]    = fb_epoch[c];
    assign fb_link.consumed[c] = fb_consumed[c];
    assign fb_link.history[c]  = fb_history[c];
  end

  assign shadow_req         = shadow_link.req;
  assign shadow_ch          = shadow_link.ch;
  assign shadow_word        = shadow_link.word;
  assign shadow_link.gnt    = shadow_gnt;
  assign shadow_link.rvalid = shadow_rvalid;
  assign shadow_link.rdata  = shadow_rdata;

  rdm_tim #(
      .NUM_CH(NUM_CH)
  ) u_tim (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_link.sink),
      .out     (out_link.source),
      .fb      (fb_link.timing),
      .shadow  (shadow_link.client),
      .overflow(overflow_link.tim)
  );

  assign overflow = overflow_link.tim_flag;

endmodule

// Power and fade detector with its interfaces brought out as flat ports for layout.
module rdm_pwr_wrap
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic clk,
    input logic rst_n,

    // FROM CHANNELIZER
    input  logic                     in_valid,
    output logic                     in_ready,
    input  item_hdr_t                in_hdr,
    input  logic signed [SAMP_W-1:0] in_i,
    input  logic signed [SAMP_W-1:0] in_q,

    // TO TIMING RECOVERY
    output logic                      out_valid,
    input  logic                      out_ready,
    output item_hdr_t                 out_hdr,
    output logic signed [ SAMP_W-1:0] out_i,
    output logic signed [ SAMP_W-1:0] out_q,
    output logic                      out_present,
    output logic        [LEVEL_W-1:0] out_level,

    // SHADOW READ
    output logic            shadow_req,
    output logic [CH_W-1:0] shadow_ch,
    output logic [     3:0] shadow_word,
    input  logic            shadow_gnt,
    input  logic            shadow_rvalid,
    input  logic [    31:0] shadow_rdata,

    output logic overflow
);

  rdm_chan_pwr_if in_link ();
  rdm_pwr_tim_if out_link ();
  rdm_shadow_rd_if shadow_link ();
  rdm_overflow_if overflow_link ();

  assign in_link.valid = in_valid;
  assign in_link.hdr   = in_hdr;
  assign in_link.i     = in_i;
  assign in_link.q     = in_q;
  assign in_ready      = in_link.ready;

  assign out_valid      = out_link.valid;
  assign out_hdr        = out_link.hdr;
  assign out_i          = out_link.i;
  assign out_q          = out_link.q;
  assign out_present    = out_link.present;
  assign out_level      = out_link.level;
  assign out_link.ready = out_ready;

  assign shadow_req         = shadow_link.req;
  assign shadow_ch          = shadow_link.ch;
  assign shadow_word        = shadow_link.word;
  assign shadow_link.gnt    = shadow_gnt;
  assign shadow_link.rvalid = shadow_rvalid;
  assign shadow_link.rdata  = shadow_rdata;

  rdm_pwr #(
      .NUM_CH(NUM_CH)
  ) u_pwr (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_link.sink),
      .out     (out_link.source),
      .shadow  (shadow_link.client),
      .overflow(overflow_link.pwr)
  );

  assign overflow = overflow_link.pwr_flag;

endmodule

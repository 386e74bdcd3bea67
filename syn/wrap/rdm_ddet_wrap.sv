// Doppler and differential detector with its interfaces brought out as flat ports for layout.
module rdm_ddet_wrap
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic clk,
    input logic rst_n,

    // FROM TIMING RECOVERY
    input  logic                      in_valid,
    output logic                      in_ready,
    input  item_hdr_t                 in_hdr,
    input  logic signed [  ISI_W-1:0] in_xm_i,
    input  logic signed [  ISI_W-1:0] in_xm_q,
    input  logic signed [  ISI_W-1:0] in_xp_i,
    input  logic signed [  ISI_W-1:0] in_xp_q,
    input  logic                      in_present,
    input  logic        [LEVEL_W-1:0] in_level,
    input  logic                      in_track,

    // TO FRAMER
    output logic                     out_valid,
    input  logic                     out_ready,
    output item_hdr_t                out_hdr,
    output logic signed [SOFT_W-1:0] out_soft_i,
    output logic signed [SOFT_W-1:0] out_soft_q,
    output logic                     out_present,

    output logic overflow
);

  rdm_tim_ddet_if in_link ();
  rdm_ddet_frm_if out_link ();
  rdm_overflow_if overflow_link ();

  assign in_link.valid   = in_valid;
  assign in_link.hdr     = in_hdr;
  assign in_link.xm_i    = in_xm_i;
  assign in_link.xm_q    = in_xm_q;
  assign in_link.xp_i    = in_xp_i;
  assign in_link.xp_q    = in_xp_q;
  assign in_link.present = in_present;
  assign in_link.level   = in_level;
  assign in_link.track   = in_track;
  assign in_ready        = in_link.ready;

  assign out_valid      = out_link.valid;
  assign out_hdr        = out_link.hdr;
  assign out_soft_i     = out_link.soft_i;
  assign out_soft_q     = out_link.soft_q;
  assign out_present    = out_link.present;
  assign out_link.ready = out_ready;

  rdm_ddet #(
      .NUM_CH(NUM_CH)
  ) u_ddet (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_link.sink),
      .out     (out_link.source),
      .overflow(overflow_link.ddet)
  );

  assign overflow = overflow_link.ddet_flag;

endmodule

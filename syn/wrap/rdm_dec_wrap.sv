// TCM Viterbi decoder with its interfaces brought out as flat ports for layout.
module rdm_dec_wrap
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic clk,
    input logic rst_n,

    // JOBS FROM FRAMER
    input  logic             in_valid,
    output logic             in_ready,
    input  item_hdr_t        in_hdr,
    input  job_e             in_job,
    input  logic             in_half,
    input  logic       [4:0] in_rows,
    input  logic       [4:0] in_cols,
    input  end_cause_e       in_cause,

    // DEINTERLEAVER READ
    output logic             dil_en,
    output logic [ CH_W-1:0] dil_ch,
    output logic             dil_half,
    output logic [      3:0] dil_row,
    output logic [      3:0] dil_col,
    input  logic [DIL_W-1:0] dil_data,

    // TO OUTPUT
    output logic             out_valid,
    input  logic             out_ready,
    output item_hdr_t        out_hdr,
    output oitem_e           out_item,
    output logic       [1:0] out_bits,
    output logic             out_fade,
    output logic             out_mismatch,
    output end_cause_e       out_cause,

    output logic overflow
);

  rdm_frm_dec_if in_link ();
  rdm_dil_rd_if dil_link ();
  rdm_dec_out_if out_link ();
  rdm_overflow_if overflow_link ();

  assign in_link.valid = in_valid;
  assign in_link.hdr   = in_hdr;
  assign in_link.job   = in_job;
  assign in_link.half  = in_half;
  assign in_link.rows  = in_rows;
  assign in_link.cols  = in_cols;
  assign in_link.cause = in_cause;
  assign in_ready      = in_link.ready;

  assign dil_en        = dil_link.en;
  assign dil_ch        = dil_link.ch;
  assign dil_half      = dil_link.half;
  assign dil_row       = dil_link.row;
  assign dil_col       = dil_link.col;
  assign dil_link.data = dil_data;

  assign out_valid      = out_link.valid;
  assign out_hdr        = out_link.hdr;
  assign out_item       = out_link.item;
  assign out_bits       = out_link.bits;
  assign out_fade       = out_link.fade;
  assign out_mismatch   = out_link.mismatch;
  assign out_cause      = out_link.cause;
  assign out_link.ready = out_ready;

  rdm_dec #(
      .NUM_CH(NUM_CH)
  ) u_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_link.sink),
      .dil     (dil_link.reader),
      .out     (out_link.source),
      .overflow(overflow_link.dec)
  );

  assign overflow = overflow_link.dec_flag;

endmodule

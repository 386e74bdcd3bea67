// Acceptor with its interfaces brought out as flat ports for layout.
module rdm_ra_acc_wrap
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
#(
    parameter int unsigned NUM_CAR = 4
) (
    input logic clk,
    input logic rst_n,

    // FROM DECODER
    input  logic             dec_valid,
    output logic             dec_ready,
    input  item_hdr_t        dec_hdr,
    input  oitem_e           dec_item,
    input  logic       [1:0] dec_bits,
    input  logic             dec_fade,
    input  logic             dec_mismatch,
    input  end_cause_e       dec_cause,

    // TO OUTPUT
    output logic             out_valid,
    input  logic             out_ready,
    output item_hdr_t        out_hdr,
    output oitem_e           out_item,
    output logic       [1:0] out_bits,
    output logic             out_fade,
    output logic             out_mismatch,
    output end_cause_e       out_cause,

    // SEQUENCER CONTEXT
    input  logic                           acc_start,
    input  logic                           acc_frame_start,
    input  logic         [      CAR_W-1:0] acc_car,
    input  logic         [FRAME_NUM_W-1:0] acc_number,
    input  logic         [     SLOT_W-1:0] acc_slot,
    input  logic         [     IMAX_W-1:0] acc_pass,
    input  cand_t                          acc_cand,
    input  ra_cfg_t                        acc_cfg,
    output logic                           acc_result,
    output acc_outcome_e                   acc_outcome,
    output logic                           acc_twin_valid,
    output logic         [     SLOT_W-1:0] acc_twin_slot,

    // BURST BITS TO CANCELLER
    output logic [PAYLOAD_W-1:0] can_bits,

    // COUNTER EVENTS
    output logic                     evt_accept_valid,
    output logic         [CAR_W-1:0] evt_accept_car,
    output acc_outcome_e             evt_accept_outcome
);

  rdm_dec_out_if dec_link ();
  rdm_dec_out_if out_link ();
  rdm_ra_acc_if acc_link ();
  rdm_ra_can_if can_link ();
  rdm_ra_evt_if evt_link ();

  // DECODER AND OUTPUT
  assign dec_link.valid    = dec_valid;
  assign dec_ready         = dec_link.ready;
  assign dec_link.hdr      = dec_hdr;
  assign dec_link.item     = dec_item;
  assign dec_link.bits     = dec_bits;
  assign dec_link.fade     = dec_fade;
  assign dec_link.mismatch = dec_mismatch;
  assign dec_link.cause    = dec_cause;
  assign out_valid         = out_link.valid;
  assign out_link.ready    = out_ready;
  assign out_hdr           = out_link.hdr;
  assign out_item          = out_link.item;
  assign out_bits          = out_link.bits;
  assign out_fade          = out_link.fade;
  assign out_mismatch      = out_link.mismatch;
  assign out_cause         = out_link.cause;

  // SEQUENCER
  assign acc_link.start       = acc_start;
  assign acc_link.frame_start = acc_frame_start;
  assign acc_link.car         = acc_car;
  assign acc_link.number      = acc_number;
  assign acc_link.slot        = acc_slot;
  assign acc_link.pass        = acc_pass;
  assign acc_link.cand        = acc_cand;
  assign acc_link.cfg         = acc_cfg;
  assign acc_result           = acc_link.result;
  assign acc_outcome          = acc_link.outcome;
  assign acc_twin_valid       = acc_link.twin_valid;
  assign acc_twin_slot        = acc_link.twin_slot;

  // CANCELLER AND EVENTS
  assign can_bits           = can_link.bits;
  assign evt_accept_valid   = evt_link.accept_valid;
  assign evt_accept_car     = evt_link.accept_car;
  assign evt_accept_outcome = evt_link.accept_outcome;

  rdm_ra_acc #(
      .NUM_CAR(NUM_CAR)
  ) u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .dec  (dec_link.sink),
      .out  (out_link.source),
      .acc  (acc_link.acc),
      .can  (can_link.acc),
      .evt  (evt_link.acc)
  );

endmodule

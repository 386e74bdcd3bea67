// Assertions bound to the acceptor.
module rdm_ra_acc_chk #(
    parameter  int unsigned NUM_CAR = 4,
    parameter  int unsigned RC_W    = 10,
    parameter  int unsigned ITEM_W  = 8,
    localparam int unsigned CAR_W   = rdm_ra_pkg::CAR_W,
    localparam int unsigned SLOT_W  = rdm_ra_pkg::SLOT_W,
    localparam int unsigned ENTRY_W = $clog2(rdm_ra_pkg::RESOLVED_MAX) + 1
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   dec_valid,
    input logic                                   dec_ready,
    input rdm_pkg::oitem_e                        dec_item,
    input logic                                   out_valid,
    input logic                                   out_ready,
    input rdm_pkg::item_hdr_t                     out_hdr,
    input rdm_pkg::oitem_e                        out_item,
    input logic                     [        1:0] out_bits,
    input logic                                   out_fade,
    input logic                                   out_mismatch,
    input rdm_pkg::end_cause_e                    out_cause,
    input logic                                   start,
    input logic                                   frame_start,
    input logic                                   result,
    input rdm_ra_pkg::acc_outcome_e               outcome,
    input logic                                   twin_valid,
    input logic                     [ SLOT_W-1:0] twin_slot,
    input logic                                   evt_valid,
    input logic                     [  CAR_W-1:0] evt_car,
    input rdm_ra_pkg::acc_outcome_e               evt_outcome,
    input logic                                   idle,                  // no candidate in hand
    input logic                                   replaying,
    input logic                     [  CAR_W-1:0] car,
    input logic                     [ SLOT_W-1:0] slot,
    input logic                     [   RC_W-1:0] rc,
    input logic                     [ ITEM_W-1:0] items,                 // PAY items collected
    input logic                     [ENTRY_W-1:0] table_count [NUM_CAR]
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;

  localparam int unsigned ITEMS_MAX = PAYLOAD_W / 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic dec_take;
  logic out_take;

  assign dec_take = dec_valid && dec_ready;
  assign out_take = out_valid && out_ready;

  // RESET
  a_dec_ready_reset :
  assert property (disable iff (1'b0) !rst_n |-> !dec_ready)
  else $error("rdm_ra_acc: decoder input ready in reset");

  a_quiet_after_reset :
  assert property (disable iff (1'b0) !rst_n |=> !out_valid && !result && !evt_valid)
  else $error("rdm_ra_acc: output or result in the cycle after reset");

  // DECODER ITEMS
  logic dec_open;  // between the decoder's OPEN and CLOSE

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_open <= 1'b0;
    end else if (dec_take && dec_item == OITEM_OPEN) begin
      dec_open <= 1'b1;
    end else if (dec_take && dec_item == OITEM_CLOSE) begin
      dec_open <= 1'b0;
    end
  end

  a_dec_in_candidate :
  assert property (dec_take |-> !idle)
  else $error("rdm_ra_acc: decoder item without a candidate context");

  a_dec_open_once :
  assert property (dec_take && dec_item == OITEM_OPEN |-> !dec_open)
  else $error("rdm_ra_acc: OPEN inside an open burst");

  a_dec_pay_inside :
  assert property (dec_take && dec_item != OITEM_OPEN |-> dec_open)
  else $error("rdm_ra_acc: PAY or CLOSE outside a burst");

  a_dec_items_fit :
  assert property (dec_take && dec_item == OITEM_PAY |-> items < ITEM_W'(ITEMS_MAX))
  else $error("rdm_ra_acc: more PAY items than the bit store holds");

  a_dec_item_count :
  assert property (dec_take && dec_item == OITEM_CLOSE |-> RC_W'(items) == rc - RC_W'(2))
  else $error("rdm_ra_acc: the decoder gave other than R·C - 2 PAY items");

  // OUTPUT HANDSHAKE
  a_out_held :
  assert property (out_valid && !out_ready |=> out_valid)
  else $error("rdm_ra_acc: output item withdrawn before it was taken");

  a_out_stable :
  assert property (out_valid && !out_ready |=> $stable(
      {out_hdr, out_item, out_bits, out_fade, out_mismatch, out_cause}
  ))
  else $error("rdm_ra_acc: output item changed while stalled");

  a_out_in_replay :
  assert property (out_valid |-> replaying)
  else $error("rdm_ra_acc: output item outside a replay");

  a_out_carrier :
  assert property (out_valid |-> out_hdr.ch == CH_W'(car) && out_hdr.kind == KIND_DATA)
  else $error("rdm_ra_acc: replayed item with a wrong channel or kind");

  // REPLAY SHAPE
  logic out_open;
  logic [ITEM_W:0] out_pays;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      out_pays <= '0;
    end else if (out_take) begin
      unique case (out_item)
        OITEM_OPEN: begin
          out_open <= 1'b1;
          out_pays <= '0;
        end
        OITEM_PAY: out_pays <= out_pays + 1'b1;
        default:   out_open <= 1'b0;
      endcase
    end
  end

  a_out_open_once :
  assert property (out_take && out_item == OITEM_OPEN |-> !out_open)
  else $error("rdm_ra_acc: OPEN inside a replay");

  a_out_pay_inside :
  assert property (out_take && out_item != OITEM_OPEN |-> out_open)
  else $error("rdm_ra_acc: PAY or CLOSE outside a replay");

  a_out_length :
  assert property (out_take && out_item == OITEM_CLOSE |->
      (ITEM_W + 1)'(out_pays) == (ITEM_W + 1)'(rc) + (ITEM_W + 1)'(INFO_WORDS * 16 - 2))
  else $error("rdm_ra_acc: replay length is not R·C + 30 PAY items");

  a_out_close_normal :
  assert property (out_valid && out_item == OITEM_CLOSE |-> out_cause == END_NORMAL)
  else $error("rdm_ra_acc: replayed CLOSE without cause NORMAL");

  // RESULTS
  logic pending;  // a start waits for its result
  logic replayed;  // the candidate's CLOSE has been taken by the output unit

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending  <= 1'b0;
      replayed <= 1'b0;
    end else begin
      if (start) begin
        pending  <= 1'b1;
        replayed <= 1'b0;
      end else if (result) begin
        pending <= 1'b0;
      end
      if (out_take && out_item == OITEM_CLOSE) begin
        replayed <= 1'b1;
      end
    end
  end

  a_start_after_result :
  assert property (start |-> !pending)
  else $error("rdm_ra_acc: a candidate started before the previous one was judged");

  a_result_pending :
  assert property (result |-> pending)
  else $error("rdm_ra_acc: result without a candidate");

  a_ok_replayed :
  assert property (result && outcome == ACC_OK |-> replayed)
  else $error("rdm_ra_acc: OK result before the replay ended");

  a_fail_silent :
  assert property (result && outcome != ACC_OK |-> !replayed && !out_open)
  else $error("rdm_ra_acc: a failed burst reached the output unit");

  a_twin_ok :
  assert property (result && twin_valid |-> outcome == ACC_OK)
  else $error("rdm_ra_acc: twin slot given with a failed outcome");

  a_twin_differs :
  assert property (result && twin_valid |-> twin_slot != slot)
  else $error("rdm_ra_acc: twin slot equals the own slot");

  a_event :
  assert property (evt_valid == result && (!evt_valid || (evt_outcome == outcome && evt_car == car)))
  else $error("rdm_ra_acc: accept event differs from the result");

  a_frame_start_apart :
  assert property (frame_start |-> idle)
  else $error("rdm_ra_acc: resolved table cleared while a candidate is in hand");

  // Budget from CLOSE in to the result, less the cycles the output unit held ready low
  int unsigned since_close;
  int unsigned stalls;
  logic timing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing <= 1'b0;
    end else if (dec_take && dec_item == OITEM_CLOSE) begin
      timing      <= 1'b1;
      since_close <= 0;
      stalls      <= 0;
    end else if (timing) begin
      since_close <= since_close + 1;
      if (out_valid && !out_ready) begin
        stalls <= stalls + 1;
      end
      if (result) begin
        timing <= 1'b0;
      end
    end
  end

  a_budget :
  assert property (result && timing |->
      since_close - stalls <= int'(rc) * T_ACC_PER_RC + T_ACC_BASE)
  else $error("rdm_ra_acc: result later than R·C + 128 cycles after CLOSE");

  // RESOLVED TABLES
  for (genvar c = 0; c < NUM_CAR; c++) begin : g_table
    a_table_bound :
    assert property (table_count[c] <= ENTRY_W'(RESOLVED_MAX))
    else $error("rdm_ra_acc: resolved table of carrier %0d past 32 entries", c);
  end

  // COVER
  c_ok :
  cover property (result && outcome == ACC_OK && twin_valid);
  c_crc :
  cover property (result && outcome == ACC_CRC);
  c_header :
  cover property (result && outcome == ACC_HEADER);
  c_dup :
  cover property (result && outcome == ACC_DUP);
  c_out_stall :
  cover property (out_valid && !out_ready);

endmodule

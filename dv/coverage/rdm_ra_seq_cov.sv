// Cover points of the SIC sequencer: frame ends, visits, candidates and twins.
module rdm_ra_seq_cov
  import rdm_ra_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       report,           // a frame leaves SIC
    input frame_status_e              report_status,
    input logic          [IMAX_W-1:0] report_passes,
    input logic                       step_end,         // last cycle of a step
    input logic                       turn_end,         // a flushed frame ends without a step
    input logic                       marked,           // the served frame is flushed
    input logic                       step_continue,
    input logic                       new_pass,
    input logic                       visit_done,
    input logic          [       1:0] visit_count,
    input logic                       visit_start,
    input logic                       result,           // the acceptor judged a candidate
    input acc_outcome_e               outcome,
    input logic                       index,            // candidate of the visit
    input logic                       cancel_done,
    input logic                       twin_valid,
    input logic          [SLOT_W-1:0] twin,
    input logic          [SLOT_W-1:0] slot,
    input logic                       touch_prev,
    input logic                       touch_next,
    input logic                       twin_touch_prev,
    input logic                       twin_touch_next
);

  logic first_ok;  // candidate 0 of this visit was accepted

  always_ff @(posedge clk) begin
    if (!rst_n || visit_start) begin
      first_ok <= 1'b0;
    end else if (result && !index) begin
      first_ok <= outcome == ACC_OK;
    end
  end

  // FRAME STATUS
  c_status_done :
  cover property (@(posedge clk) disable iff (!rst_n) report && report_status == FST_DONE);
  c_status_capped :
  cover property (@(posedge clk) disable iff (!rst_n) report && report_status == FST_CAPPED);
  c_status_flushed :
  cover property (@(posedge clk) disable iff (!rst_n) report && report_status == FST_FLUSHED);
  c_flushed_before_first_step :
  cover property (@(posedge clk) disable iff (!rst_n)
      report && report_status == FST_FLUSHED && report_passes == '0);

  // END OF A STEP
  c_next_same_pass :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && step_continue && !new_pass);
  c_next_new_pass :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && new_pass);
  c_flush_inside_step :
  cover property (@(posedge clk) disable iff (!rst_n) step_end && marked);
  c_flush_between_steps :
  cover property (@(posedge clk) disable iff (!rst_n) turn_end);

  // CANDIDATES
  c_candidates_0 :
  cover property (@(posedge clk) disable iff (!rst_n) visit_done && visit_count == 2'd0);
  c_candidates_1 :
  cover property (@(posedge clk) disable iff (!rst_n) visit_done && visit_count == 2'd1);
  c_candidates_2 :
  cover property (@(posedge clk) disable iff (!rst_n) visit_done && visit_count == 2'd2);
  c_both_decoded :
  cover property (@(posedge clk) disable iff (!rst_n)
      result && index && outcome == ACC_OK && first_ok);

  // CANCELLATIONS
  c_twin_before_its_visit :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_done && twin_valid && twin > slot);
  c_twin_after_its_visit :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_done && twin_valid && twin < slot);
  c_touch_prev :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_done && touch_prev);
  c_touch_next :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_done && touch_next);
  c_twin_touch_prev :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_done && twin_valid && twin_touch_prev);
  c_twin_touch_next :
  cover property (@(posedge clk) disable iff (!rst_n) cancel_done && twin_valid && twin_touch_next);

endmodule

bind rdm_ra_seq rdm_ra_seq_cov u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .report         (ctl.frame_valid),
    .report_status  (ctl.frame_status),
    .report_passes  (ctl.frame_passes),
    .step_end       (state == E_STEP_END),
    .turn_end       (turn_end),
    .marked         (e_marked),
    .step_continue  (step_continue),
    .new_pass       (new_pass),
    .visit_done     (state == E_DET_WAIT && visit.done),
    .visit_count    (visit.count),
    .visit_start    (visit_start),
    .result         (acc.result),
    .outcome        (acc.outcome),
    .index          (e_index),
    .cancel_done    (cancel_done),
    .twin_valid     (e_twin_valid),
    .twin           (e_twin),
    .slot           (e_slot),
    .touch_prev     (can.touch_prev),
    .touch_next     (can.touch_next),
    .twin_touch_prev(can.twin_touch_prev),
    .twin_touch_next(can.twin_touch_next)
);

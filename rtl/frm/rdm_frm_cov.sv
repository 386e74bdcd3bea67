// Cover points of the framer, and the read spacing of its context stores.
module rdm_frm_cov
  import rdm_frm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               accept,        // context stores read
    input logic               s1_valid,
    input logic               s2_valid,      // context read data in use
    input logic               state_same,    // state store output equals its unregistered data
    input logic               held_valid,
    input logic               hazard,
    input logic               report_valid,
    input logic               post_found,    // a burst closes on its postamble
    input logic [INDEX_W-1:0] post_index,    // symbol index in the block when it is found
    input logic [  LEN_W-1:0] post_len,
    input logic [  WIN_W-1:0] post_win
);

  // The first edge resets the control state, so checks start at the second.
  logic armed;

  always_ff @(posedge clk) begin
    armed <= rst_n;
  end

  // READ SPACING
  // The context stores are read on accept and their data is used while s2 holds the item. No
  // read falls in the cycle before a cycle of use, so one cycle of read latency more or less
  // gives the same data in every cycle of use.
  a_no_read_before_use :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) accept |=> !s2_valid);
  a_use_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      s2_valid |-> $past(s1_valid) || $past(s2_valid));
  a_stage_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s1_valid |-> $past(accept));
  a_state_same_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s2_valid |-> state_same);

  // COVER POINTS
  c_park_report :
  cover property (@(posedge clk) disable iff (!rst_n) report_valid);
  c_postamble_window_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      post_found && 32'(post_index) + 1 == 32'(post_len));
  c_postamble_window_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      post_found && 32'(post_index) + 1 == 32'(post_len) + 32'(post_win) && post_win != '0);
  c_same_channel_wait :
  cover property (@(posedge clk) disable iff (!rst_n) held_valid && hazard && !s1_valid);

endmodule

bind rdm_frm rdm_frm_cov u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .accept      (accept),
    .s1_valid    (s1_valid),
    .s2_valid    (s2_valid),
    .state_same  (state_rdata == u_state.read_data),
    .held_valid  (held_valid),
    .hazard      (hazard),
    .report_valid(park.report_valid),
    .post_found  (u_tail.data_job && u_tail.data_job_fields.job == rdm_pkg::JOB_CLOSE &&
                  u_tail.data_job_fields.cause == rdm_pkg::END_NORMAL),
    .post_index  (u_tail.state.index),
    .post_len    (u_tail.cfg.post_len),
    .post_win    (u_tail.cfg.post_win)
);

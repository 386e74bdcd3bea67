// Cover points of the acceptor: every outcome of a judged burst.
module rdm_ra_acc_cov
  import rdm_ra_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         accept_valid,
    input acc_outcome_e accept_outcome
);

  // OUTCOMES
  c_outcome_ok :
  cover property (@(posedge clk) disable iff (!rst_n) accept_valid && accept_outcome == ACC_OK);
  c_outcome_crc :
  cover property (@(posedge clk) disable iff (!rst_n) accept_valid && accept_outcome == ACC_CRC);
  c_outcome_header :
  cover property (@(posedge clk) disable iff (!rst_n) accept_valid && accept_outcome == ACC_HEADER);
  c_outcome_dup :
  cover property (@(posedge clk) disable iff (!rst_n) accept_valid && accept_outcome == ACC_DUP);

endmodule

bind rdm_ra_acc rdm_ra_acc_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept_valid  (evt.accept_valid),
    .accept_outcome(evt.accept_outcome)
);

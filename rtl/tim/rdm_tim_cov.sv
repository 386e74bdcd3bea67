// Cover points of the timing loop's fade rule and symbol spacing.
module rdm_tim_cov
  import rdm_tim_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                update,       // a symbol updates the loop context
    input logic [ NSIZE_W-1:0] n_size,
    input logic [ NSIZE_W-1:0] n_size_next,
    input logic [ NSIZE_W-1:0] n_max,
    input logic [NTRACK_W-1:0] n_track,
    input logic [  SKIP_W-1:0] skip_next
);

  logic grown;
  logic shrunk;

  assign grown  = n_size_next == n_max && n_size != n_max;
  assign shrunk = n_size_next == NSIZE_W'(n_track) && n_size > NSIZE_W'(n_track);

  // FADE RULE
  c_n_reaches_max :
  cover property (@(posedge clk) disable iff (!rst_n) update && grown);
  c_n_returns_to_track :
  cover property (@(posedge clk) disable iff (!rst_n) update && shrunk);

  // SYMBOL SPACING
  // Four samples a symbol leave a skip of 3, so a step across a sample boundary leaves 2 or 4.
  c_step_three_samples :
  cover property (@(posedge clk) disable iff (!rst_n) update && skip_next == SKIP_W'(2));
  c_step_five_samples :
  cover property (@(posedge clk) disable iff (!rst_n) update && skip_next == SKIP_W'(4));

endmodule

bind rdm_tim rdm_tim_cov u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .update     (loop_write && !stage_marker[8] && s8_emit),
    .n_size     (s8_loop.n_size),
    .n_size_next(s8_loop_next.n_size),
    .n_max      (s8_loop.cfg.n_max),
    .n_track    (s8_loop.cfg.n_track),
    .skip_next  (s8_loop_next.skip)
);

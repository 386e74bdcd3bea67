// Cover points of the decoder's jobs and traceback.
module rdm_dec_cov
  import rdm_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input kind_e            in_kind,
    input logic             in_flush,
    input job_e             in_job,
    input logic       [4:0] in_rows,
    input logic       [4:0] in_cols,
    input end_cause_e       in_cause,
    input logic             traceback_busy
);

  logic take;
  logic block;
  logic close;
  logic flush;

  assign take  = in_valid && in_ready;
  assign block = take && in_kind == KIND_DATA && in_job == JOB_BLOCK;
  assign close = take && in_kind == KIND_DATA && in_job == JOB_CLOSE;
  assign flush = take && in_kind == KIND_APPLY && in_flush;

  // BLOCK SHAPES
  c_shape_16 :
  cover property (@(posedge clk) disable iff (!rst_n) block && 10'(in_rows) * 10'(in_cols) == 10'd16);
  c_shape_256 :
  cover property (@(posedge clk) disable iff (!rst_n) block && in_rows == 5'd16 && in_cols == 5'd16);
  c_rows_1 :
  cover property (@(posedge clk) disable iff (!rst_n) block && in_rows == 5'd1);
  c_cols_1 :
  cover property (@(posedge clk) disable iff (!rst_n) block && in_cols == 5'd1);
  c_rows_16 :
  cover property (@(posedge clk) disable iff (!rst_n) block && in_rows == 5'd16 && in_cols != 5'd16);
  c_cols_16 :
  cover property (@(posedge clk) disable iff (!rst_n) block && in_cols == 5'd16 && in_rows != 5'd16);

  // CLOSE CAUSES
  c_close_normal :
  cover property (@(posedge clk) disable iff (!rst_n) close && in_cause == END_NORMAL);
  c_close_no_postamble :
  cover property (@(posedge clk) disable iff (!rst_n) close && in_cause == END_NO_POSTAMBLE);
  c_close_lost :
  cover property (@(posedge clk) disable iff (!rst_n) close && in_cause == END_LOST);
  c_close_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) close && in_cause == END_TRUNCATED);

  // FLUSH DURING TRACEBACK
  c_flush_in_traceback :
  cover property (@(posedge clk) disable iff (!rst_n) flush && traceback_busy);
  c_truncated_in_traceback :
  cover property (@(posedge clk) disable iff (!rst_n)
      close && in_cause == END_TRUNCATED && traceback_busy);

endmodule

bind rdm_dec rdm_dec_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_valid      (in.valid),
    .in_ready      (in.ready),
    .in_kind       (in.hdr.kind),
    .in_flush      (in.hdr.flush),
    .in_job        (in.job),
    .in_rows       (in.rows),
    .in_cols       (in.cols),
    .in_cause      (in.cause),
    .traceback_busy(u_traceback.state != u_traceback.TB_IDLE)
);

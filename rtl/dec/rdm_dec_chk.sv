// Assertions on the decoder's links, queues and survivor banks.
module rdm_dec_chk
  import rdm_pkg::*;
  import rdm_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job input
    input logic                     in_valid,
    input logic                     in_ready,
    input item_hdr_t                in_hdr,
    input job_e                     in_job,
    input logic                     in_half,
    input logic       [SHAPE_W-1:0] in_rows,
    input logic       [SHAPE_W-1:0] in_cols,
    input end_cause_e               in_cause,

    // Output
    input logic             out_valid,
    input logic             out_ready,
    input item_hdr_t        out_hdr,
    input oitem_e           out_item,
    input logic       [1:0] out_bits,
    input logic             out_fade,
    input logic             out_mismatch,
    input end_cause_e       out_cause,

    // Queues
    input logic job_full,
    input logic job_pop,
    input logic job_valid,
    input logic trace_full,
    input logic trace_push,
    input logic trace_pop,
    input logic trace_valid,

    // Deinterleaver reads
    input logic               dil_en,
    input logic [INDEX_W-1:0] dil_row,
    input logic [INDEX_W-1:0] dil_col,
    input logic [INDEX_W-1:0] last_row,
    input logic [INDEX_W-1:0] last_col,

    // Survivor banks
    input logic        [            1:0] bank_busy,
    input logic        [            1:0] bank_ready,
    input logic                          surv_wr_en,
    input logic        [SURV_ADDR_W-1:0] surv_wr_addr,
    input logic                          surv_rd_en,
    input logic        [SURV_ADDR_W-1:0] surv_rd_addr,
    input logic signed [       PM_W-1:0] path_metric [NUM_STATES],
    input logic                          metric_start               // start metrics load
);

  localparam int unsigned BANK_BIT = SURV_ADDR_W - 1;

  // The sink of the real chain is always ready. A testbench that stalls the output on purpose
  // runs with +DEC_SINK_STALL.
  bit sink_may_stall;

  initial begin
    sink_may_stall = $test$plusargs("DEC_SINK_STALL");
  end

  // JOB HANDSHAKE
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> in_valid)
  else $error("rdm_dec: job withdrawn before it was taken");
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready |=> $stable(
      {in_hdr, in_job, in_half, in_rows, in_cols, in_cause}
  ))
  else $error("rdm_dec: job changed while it waited");
  a_in_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_hdr.kind == KIND_DATA && in_job == JOB_BLOCK
    |-> in_rows inside {[1 : 16]} && in_cols inside {[1 : 16]}
        && 32'(in_rows) * 32'(in_cols) >= 16)
  else $error("rdm_dec: BLOCK of %0d x %0d", in_rows, in_cols);

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid)
  else $error("rdm_dec: output item withdrawn");
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      {out_hdr, out_item, out_bits, out_fade, out_mismatch, out_cause}
  ))
  else $error("rdm_dec: output item changed while stalled");
  a_out_sink_ready :
  assert property (@(posedge clk) disable iff (!rst_n || sink_may_stall) out_valid |-> out_ready)
  else $error("rdm_dec: the output unit was not ready");
  a_pay_is_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_item == OITEM_PAY |-> out_hdr.kind == KIND_DATA)
  else $error("rdm_dec: PAY item with an APPLY header");

  // QUEUES
  a_job_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_valid && job_full))
  else $error("rdm_dec: job queue full");
  a_job_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> job_valid)
  else $error("rdm_dec: job queue popped while empty");
  a_trace_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(trace_push && trace_full))
  else $error("rdm_dec: trace queue full");
  a_trace_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) trace_pop |-> trace_valid)
  else $error("rdm_dec: trace queue popped while empty");
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("rdm_dec: job accepted in reset");

  // DEINTERLEAVER READS
  a_dil_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    dil_en |-> dil_row <= last_row && dil_col <= last_col)
  else $error("rdm_dec: deinterleaver read outside the block");

  // SURVIVOR BANKS
  a_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    surv_wr_en |-> bank_busy[surv_wr_addr[BANK_BIT]] && !bank_ready[surv_wr_addr[BANK_BIT]])
  else $error("rdm_dec: survivor write to a bank it does not own");
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    surv_rd_en |-> bank_busy[surv_rd_addr[BANK_BIT]])
  else $error("rdm_dec: survivor read of a released bank");
  a_banks_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    surv_wr_en && surv_rd_en |-> surv_wr_addr[BANK_BIT] != surv_rd_addr[BANK_BIT])
  else $error("rdm_dec: ACS and traceback on one bank");

  // PATH METRICS
  // The metrics have no reset and hold their power-up values until the first block loads its
  // start metrics, so they are judged only from that load on.
  logic metrics_loaded;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      metrics_loaded <= 1'b0;
    end else if (metric_start) begin
      metrics_loaded <= 1'b1;
    end
  end

  // The metrics never wrap: 256 steps of at most 356 keep them inside 20 bits.
  for (genvar state = 0; state < NUM_STATES; state++) begin : g_metric
    a_metric_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      metrics_loaded |-> path_metric[state] > -(PM_W'(1) <<< (PM_W - 1)) + PM_W'(1024) &&
        path_metric[state] < (PM_W'(1) <<< (PM_W - 1)) - PM_W'(1024))
    else $error("rdm_dec: path metric %0d near the 20-bit limit", path_metric[state]);
  end

  // COVER
  c_out_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready);
  c_both_banks :
  cover property (@(posedge clk) disable iff (!rst_n) bank_busy == 2'b11);
  c_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) surv_wr_en && surv_rd_en);

endmodule

// Cover points of the channelizer's rates, FIR queue and input spacing.
module rdm_chan_cov
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH        = 48,
    parameter int unsigned QUEUE_LEVEL_W = 8
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      pop,
    input logic                      head_data,
    input logic                      head_apply,
    input logic                      head_flush,
    input rate_e                     head_rate,
    input logic  [QUEUE_LEVEL_W-1:0] level,
    input logic                      overrun
);

  logic fir_job;

  assign fir_job = pop && head_data;

  // SYMBOL RATES
  c_rate_2400 :
  cover property (@(posedge clk) disable iff (!rst_n) fir_job && head_rate == RATE_2400);
  c_rate_4800 :
  cover property (@(posedge clk) disable iff (!rst_n) fir_job && head_rate == RATE_4800);
  c_rate_9600 :
  cover property (@(posedge clk) disable iff (!rst_n) fir_job && head_rate == RATE_9600);

  // MARKERS
  c_marker :
  cover property (@(posedge clk) disable iff (!rst_n) pop && head_apply && !head_flush);
  c_flush_marker :
  cover property (@(posedge clk) disable iff (!rst_n) pop && head_apply && head_flush);

  // FIR QUEUE AND INPUT
  // The queue is sized so that it cannot fill, so the deepest point covered is one entry for
  // every channel, which a sweep that lands all CIC outputs at once leaves.
  c_queue_one_per_channel :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(level) >= NUM_CH);
  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun);

endmodule

bind rdm_chan rdm_chan_cov #(
    .NUM_CH       (NUM_CH),
    .QUEUE_LEVEL_W(QUEUE_LEVEL_W)
) u_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .pop       (queue_pop),
    .head_data (head_data),
    .head_apply(head_apply),
    .head_flush(head_flush),
    .head_rate (head_rate),
    .level     (queue_level),
    .overrun   (sched.overrun)
);

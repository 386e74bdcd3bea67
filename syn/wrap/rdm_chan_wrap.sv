// Channelizer with its interfaces brought out as flat ports for layout.
module rdm_chan_wrap
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axis_tvalid,
    input logic [31:0] s_axis_tdata,

    // SCHEDULE FROM CONTROL
    output logic                           sched_sample_valid,
    output logic                           sched_overrun,
    output logic                           sched_inject_valid,
    output logic [   CH_W-1:0]             sched_inject_ch,
    input  logic [COUNT_W-1:0]             sched_sample_count,
    input  logic [ NUM_CH-1:0]             sched_active_en,
    input  logic [ NUM_CH-1:0]             sched_inject_due,
    input  logic [ NUM_CH-1:0]             sched_inject_flush,
    input  logic [ NUM_CH-1:0]             sched_pend_en,
    input  logic [ NUM_CH-1:0][       1:0] sched_pend_rate,
    input  logic [ NUM_CH-1:0][BANK_W-1:0] sched_pend_bank,
    input  logic [ NUM_CH-1:0][      31:0] sched_pend_freq,

    // COEFFICIENT ACCESS
    input  logic                        coef_req,
    input  logic                        coef_write,
    input  logic        [   BANK_W-1:0] coef_bank,
    input  logic        [FIR_TAP_W-1:0] coef_tap,
    input  logic signed [   COEF_W-1:0] coef_wdata,
    output logic                        coef_ack,
    output logic signed [   COEF_W-1:0] coef_rdata,

    // TO POWER DETECTOR
    output logic                     out_valid,
    input  logic                     out_ready,
    output item_hdr_t                out_hdr,
    output logic signed [SAMP_W-1:0] out_i,
    output logic signed [SAMP_W-1:0] out_q,

    output logic overflow
);

  rdm_sched_if #(.NUM_CH(NUM_CH)) sched_link ();
  rdm_coef_if coef_link ();
  rdm_chan_pwr_if out_link ();
  rdm_overflow_if overflow_link ();

  assign sched_sample_valid      = sched_link.sample_valid;
  assign sched_overrun           = sched_link.overrun;
  assign sched_inject_valid      = sched_link.inject_valid;
  assign sched_inject_ch         = sched_link.inject_ch;
  assign sched_link.sample_count = sched_sample_count;
  assign sched_link.active_en    = sched_active_en;
  assign sched_link.inject_due   = sched_inject_due;
  assign sched_link.inject_flush = sched_inject_flush;
  assign sched_link.pend_en      = sched_pend_en;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_pend
    assign sched_link.pend_rate[c] = rate_e'(sched_pend_rate[c]);
    assign sched_link.pend_bank[c] = sched_pend_bank[c];
    assign sched_link.pend_freq[c] = sched_pend_freq[c];
  end

  assign coef_link.req   = coef_req;
  assign coef_link.write = coef_write;
  assign coef_link.bank  = coef_bank;
  assign coef_link.tap   = coef_tap;
  assign coef_link.wdata = coef_wdata;
  assign coef_ack        = coef_link.ack;
  assign coef_rdata      = coef_link.rdata;

  assign out_valid      = out_link.valid;
  assign out_hdr        = out_link.hdr;
  assign out_i          = out_link.i;
  assign out_q          = out_link.q;
  assign out_link.ready = out_ready;

  rdm_chan #(
      .NUM_CH(NUM_CH)
  ) u_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .sched        (sched_link.chan),
      .coef         (coef_link.ram),
      .out          (out_link.source),
      .overflow     (overflow_link.chan)
  );

  assign overflow = overflow_link.chan_flag;

endmodule

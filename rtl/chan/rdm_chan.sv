// Channelizer: time-shared NCO mixer, CIC and polyphase FIR for every channel in use.
module rdm_chan
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_axis_tvalid,
    input logic                  [31:0] s_axis_tdata,   // [15:0] I, [31:16] Q
          rdm_sched_if.chan             sched,
          rdm_coef_if.ram               coef,
          rdm_chan_pwr_if.source        out,
          rdm_overflow_if.chan          overflow
);

  // Worst case of the FIR queue: every channel's CIC output lands in one sweep and each starts a
  // 256-tap job of 65 cycles, while the sweeps that follow every 8 samples at S_min >= NUM_CH + 16
  // add one entry per channel.
  function automatic int unsigned queue_bound(int unsigned channels);
    int unsigned job_cycles;
    int unsigned sweep_gap;
    job_cycles = (FIR_TAPS / FIR_LANES + 1) * channels;
    sweep_gap  = CIC_DECIM * (channels + 16);
    return channels * (1 + (job_cycles + sweep_gap - 1) / sweep_gap);
  endfunction

  localparam int unsigned QUEUE_DEPTH = 2 ** $clog2(queue_bound(NUM_CH));
  localparam int unsigned REUSE_GAP = 5;  // integrator read to write-back, plus one
  localparam int unsigned ENTRY_W = CH_W + STAMP_W + 3 + 2 + BANK_W + 2 * SAMP_W;
  localparam int unsigned QUEUE_LEVEL_W = $clog2(QUEUE_DEPTH + 4);

  // SWEEP
  logic                      slot_valid;
  logic        [   CH_W-1:0] slot_ch;
  logic                      slot_process;
  logic                      slot_inject;
  logic                      slot_flush;
  logic        [STAMP_W-1:0] slot_stamp;
  logic signed [   IN_W-1:0] slot_i;
  logic signed [   IN_W-1:0] slot_q;

  rdm_chan_sweep #(
      .NUM_CH   (NUM_CH),
      .REUSE_GAP(REUSE_GAP)
  ) u_sweep (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (s_axis_tvalid),
      .in_data     (s_axis_tdata),
      .sample_count(sched.sample_count[STAMP_W-1:0]),
      .active_en   (sched.active_en),
      .inject_due  (sched.inject_due),
      .inject_flush(sched.inject_flush),
      .sample_valid(sched.sample_valid),
      .overrun     (sched.overrun),
      .slot_valid  (slot_valid),
      .slot_ch     (slot_ch),
      .slot_process(slot_process),
      .slot_inject (slot_inject),
      .slot_flush  (slot_flush),
      .slot_stamp  (slot_stamp),
      .slot_i      (slot_i),
      .slot_q      (slot_q)
  );

  assign sched.inject_valid = slot_valid && slot_inject;
  assign sched.inject_ch    = slot_ch;

  // NCO, MIXER AND CIC
  logic                      push;
  logic        [   CH_W-1:0] push_ch;
  logic        [STAMP_W-1:0] push_stamp;
  logic                      push_data;
  logic                      push_apply;
  logic                      push_flush;
  rate_e                     push_rate;
  logic        [ BANK_W-1:0] push_bank;
  logic signed [ SAMP_W-1:0] push_i;
  logic signed [ SAMP_W-1:0] push_q;

  rdm_chan_slot #(
      .NUM_CH(NUM_CH)
  ) u_slot (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot_valid  (slot_valid),
      .slot_ch     (slot_ch),
      .slot_process(slot_process),
      .slot_inject (slot_inject),
      .slot_flush  (slot_flush),
      .slot_stamp  (slot_stamp),
      .slot_i      (slot_i),
      .slot_q      (slot_q),
      .pend_en     (sched.pend_en),
      .pend_rate   (sched.pend_rate),
      .pend_bank   (sched.pend_bank),
      .pend_freq   (sched.pend_freq),
      .push        (push),
      .push_ch     (push_ch),
      .push_stamp  (push_stamp),
      .push_data   (push_data),
      .push_apply  (push_apply),
      .push_flush  (push_flush),
      .push_rate   (push_rate),
      .push_bank   (push_bank),
      .push_i      (push_i),
      .push_q      (push_q)
  );

  // FIR QUEUE
  logic                            queue_full;
  logic                            queue_valid;
  logic                            queue_pop;
  logic        [      ENTRY_W-1:0] queue_head;
  // verilator lint_off UNUSEDSIGNAL
  logic        [QUEUE_LEVEL_W-1:0] queue_level;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL
  logic        [         CH_W-1:0] head_ch;
  logic        [      STAMP_W-1:0] head_stamp;
  logic                            head_data;
  logic                            head_apply;
  logic                            head_flush;
  rate_e                           head_rate;
  logic        [       BANK_W-1:0] head_bank;
  logic signed [       SAMP_W-1:0] head_i;
  logic signed [       SAMP_W-1:0] head_q;

  rdm_chan_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(ENTRY_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(push),
      .push_data({
        push_ch, push_stamp, push_data, push_apply, push_flush, push_rate, push_bank, push_q, push_i
      }),
      .full(queue_full),
      .head_valid(queue_valid),
      .head_data(queue_head),
      .pop(queue_pop),
      .level(queue_level)
  );

  assign {head_ch, head_stamp, head_data, head_apply, head_flush, head_rate, head_bank, head_q,
          head_i} = queue_head;

  // COEFFICIENTS
  localparam int unsigned COEF_A_W = BANK_W + $clog2(FIR_TAPS / FIR_LANES);

  logic                        coef_read;
  logic [        COEF_A_W-1:0] coef_addr;
  logic [FIR_LANES*COEF_W-1:0] coef_data;
  // verilator lint_off UNUSEDSIGNAL
  logic                        host_access;  // read by the bound checker
  // verilator lint_on UNUSEDSIGNAL

  rdm_chan_coef u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .fir_read   (coef_read),
      .fir_addr   (coef_addr),
      .fir_data   (coef_data),
      .host_req   (coef.req),
      .host_write (coef.write),
      .host_bank  (coef.bank),
      .host_tap   (coef.tap),
      .host_wdata (coef.wdata),
      .host_ack   (coef.ack),
      .host_rdata (coef.rdata),
      .host_access(host_access)
  );

  // FIR
  logic                     out_valid;
  logic                     out_ready;
  item_hdr_t                out_hdr;
  logic signed [SAMP_W-1:0] out_i;
  logic signed [SAMP_W-1:0] out_q;
  logic                     out_overflow;

  rdm_chan_fir #(
      .NUM_CH(NUM_CH)
  ) u_fir (
      .clk         (clk),
      .rst_n       (rst_n),
      .head_valid  (queue_valid),
      .head_ch     (head_ch),
      .head_stamp  (head_stamp),
      .head_data   (head_data),
      .head_apply  (head_apply),
      .head_flush  (head_flush),
      .head_rate   (head_rate),
      .head_bank   (head_bank),
      .head_i      (head_i),
      .head_q      (head_q),
      .pop         (queue_pop),
      .coef_read   (coef_read),
      .coef_addr   (coef_addr),
      .coef_data   (coef_data),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_hdr     (out_hdr),
      .out_i       (out_i),
      .out_q       (out_q),
      .out_overflow(out_overflow)
  );

  assign out.valid = out_valid;
  assign out.hdr   = out_hdr;
  assign out.i     = out_i;
  assign out.q     = out_q;
  assign out_ready = out.ready;

  // OVERFLOW
  assign overflow.chan_flag = (push && queue_full) || out_overflow;

endmodule

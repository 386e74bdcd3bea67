// Control unit: APB registers, shadow store, apply sequencer, admission and counters.
module rdm_ctrl #(
    parameter int unsigned NUM_CH      = 48,
    parameter int unsigned RATE_BUDGET = 96,
    parameter int unsigned POOL_WORDS  = 8192
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          psel,
    input  logic                          penable,
    input  logic                          pwrite,
    input  logic                   [15:0] paddr,
    input  logic                   [31:0] pwdata,
    input  logic                   [ 3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                   [ 2:0] pprot,       // protection is not checked
    // verilator lint_on UNUSEDSIGNAL
    output logic                   [31:0] prdata,
    output logic                          pready,
    output logic                          pslverr,
    output logic                          irq,
           rdm_sched_if.ctrl              sched,
           rdm_coef_if.host               coef,
           rdm_park_if.ctrl               park,
           rdm_out_ctl_if.ctrl            outc,
           rdm_frm_evt_if.ctrl            evt,
           rdm_shadow_rd_if.server        shadow_pwr,
           rdm_shadow_rd_if.server        shadow_tim,
           rdm_shadow_rd_if.server        shadow_frm,
           rdm_overflow_if.ctrl           overflow
);

  import rdm_pkg::*;

  localparam int unsigned IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned PAGE_CNT_W = 10;
  localparam int unsigned POOL_PAGES = POOL_WORDS / PAGE_WORDS;

  rdm_ctrl_reg_if #(
      .NUM_CH    (NUM_CH),
      .PAGE_CNT_W(PAGE_CNT_W)
  ) regs ();

  // REGISTER BLOCK
  rdm_ctrl_regs #(
      .NUM_CH     (NUM_CH),
      .RATE_BUDGET(RATE_BUDGET),
      .POOL_WORDS (POOL_WORDS),
      .PAGE_CNT_W (PAGE_CNT_W)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .coef   (coef),
      .core   (regs)
  );

  // SAMPLE COUNTER
  logic [31:0] sample_count;

  rdm_ctrl_counter u_sample_count (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (1'b0),
      .event_valid(sched.sample_valid),
      .count      (sample_count)
  );

  assign regs.sample_count = sample_count;

  // SHADOW STORE
  rdm_ctrl_shadow #(
      .NUM_CH(NUM_CH)
  ) u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .shadow_pwr (shadow_pwr),
      .shadow_tim (shadow_tim),
      .shadow_frm (shadow_frm),
      .host_req   (regs.host_req),
      .host_write (regs.host_write),
      .host_ch    (regs.host_ch),
      .host_word  (regs.host_word),
      .host_wdata (regs.host_wdata),
      .host_gnt   (regs.host_gnt),
      .host_rvalid(regs.host_rvalid),
      .host_rdata (regs.host_rdata)
  );

  // APPLY HANDSHAKE
  apply_state_e                  state       [NUM_CH];
  logic         [PAGE_CNT_W-1:0] pend_quota  [NUM_CH];
  logic         [PAGE_CNT_W-1:0] active_quota[NUM_CH];
  logic         [PAGE_CNT_W-1:0] limit_quota [NUM_CH];
  logic                          late_report;
  logic                          misorder;

  rdm_ctrl_apply #(
      .NUM_CH    (NUM_CH),
      .PAGE_CNT_W(PAGE_CNT_W)
  ) u_apply (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched       (sched),
      .park        (park),
      .cmd_valid   (regs.cmd_valid),
      .cmd_ch      (regs.cmd_ch),
      .cmd_flush   (regs.cmd_flush),
      .cmd_quota   (regs.cand_quota),
      .report_taken(regs.report_taken),
      .ctrl_write  (regs.ctrl_write),
      .freq_write  (regs.freq_write),
      .write_ch    (regs.host_ch),
      .write_data  (regs.host_wdata),
      .retire_valid(outc.retire_valid),
      .retire_ch   (outc.retire_ch[IDX_W-1:0]),
      .stamp_read  (regs.stamp_read),
      .stamp_ch    (regs.stamp_ch),
      .stamp_sel   (regs.stamp_sel),
      .stamp_rdata (regs.stamp_rdata),
      .state       (state),
      .active_en   (regs.active_en),
      .active_rate (regs.active_rate),
      .active_bank (regs.active_bank),
      .active_quota(active_quota),
      .pend_en     (regs.pend_en),
      .pend_rate   (regs.pend_rate),
      .pend_quota  (pend_quota),
      .limit_quota (limit_quota),
      .bank_locked (regs.bank_locked),
      .sample_count(sample_count),
      .apply_done  (regs.apply_done),
      .late_report (late_report),
      .misorder    (misorder)
  );

  assign regs.report_ch = park.report_ch[IDX_W-1:0];

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_status
    assign regs.state[ch]        = state[ch];
    assign regs.active_quota[ch] = active_quota[ch];
    assign regs.held[ch]         = outc.held[ch];
    assign outc.quota[ch]        = limit_quota[ch];
  end

  // ADMISSION
  rdm_ctrl_admit #(
      .NUM_CH     (NUM_CH),
      .RATE_BUDGET(RATE_BUDGET),
      .POOL_PAGES (POOL_PAGES),
      .PAGE_CNT_W (PAGE_CNT_W)
  ) u_admit (
      .clk         (clk),
      .rst_n       (rst_n),
      .state       (state),
      .active_en   (regs.active_en),
      .active_rate (regs.active_rate),
      .active_quota(limit_quota),
      .pend_en     (regs.pend_en),
      .pend_rate   (regs.pend_rate),
      .pend_quota  (pend_quota),
      .held        (regs.held),
      .cand_start  (regs.cand_start),
      .cand_ch     (regs.cmd_ch),
      .cand_units  (regs.cand_units),
      .cand_quota  (regs.cand_quota),
      .cand_done   (regs.cand_done),
      .cand_ok     (regs.cand_ok),
      .rate_used   (regs.rate_used),
      .pages_used  (regs.pages_used)
  );

  // PER-CHANNEL COUNTERS
  logic [      2:0] count_event;
  logic [IDX_W-1:0] count_event_ch [3];
  logic [      2:0] count_overflow;

  assign count_event[0] = outc.deliver_valid;
  assign count_event[1]    = outc.close_valid && (outc.close_cause inside {END_NO_POSTAMBLE, END_LOST});
  assign count_event[2] = evt.fade_onset;
  assign count_event_ch[0] = outc.deliver_ch[IDX_W-1:0];
  assign count_event_ch[1] = outc.close_ch[IDX_W-1:0];
  assign count_event_ch[2] = evt.fade_ch[IDX_W-1:0];

  for (genvar bank = 0; bank < 3; bank++) begin : g_count
    rdm_ctrl_count #(
        .NUM_CH(NUM_CH)
    ) u_count (
        .clk        (clk),
        .rst_n      (rst_n),
        .event_valid(count_event[bank]),
        .event_ch   (count_event_ch[bank]),
        .op_valid   (regs.count_op[bank]),
        .op_clear   (regs.count_clear),
        .op_ch      (regs.count_ch),
        .op_rdata   (regs.count_rdata[bank]),
        .overflow   (count_overflow[bank])
    );
  end

  // INTERRUPT CAUSES
  logic unit_overflow;

  assign unit_overflow = overflow.chan_flag || overflow.pwr_flag || overflow.tim_flag || overflow.ddet_flag ||
                         overflow.frm_flag || overflow.dec_flag || overflow.out_flag;

  assign regs.drop_event     = outc.drop_valid;
  assign regs.overrun_event  = sched.overrun;
  assign regs.internal_event = late_report || misorder || (count_overflow != '0) || unit_overflow;

endmodule

// Directed and random cases of tb_ctrl_out, run in order from one reset.

// RESET
task automatic do_reset(int unsigned cycles);
  @(posedge clk);
  #1;
  rst_n = 1'b0;
  samples_on = 1'b0;
  items.delete();
  for (int unit = 0; unit < 3; unit++) begin
    load_queue[unit].delete();
    load_pending[unit].delete();
  end
  @(posedge clk);
  repeat (cycles) begin
    @(negedge clk);
    check(!pready && !m_axis_tvalid && !irq && !dec.ready, "outputs active in reset");
  end
  tb_count = 0;
  for (int ch = 0; ch < NUM_CH; ch++) begin
    expect_valid[ch] = 1'b0;
  end
  out_words.delete();
  out_users.delete();
  #1;
  rst_n = 1'b1;
endtask

// A sample can arrive in the first cycles after a reset in traffic, so SAMPLE_COUNT is left out
// there.
task automatic case_reset_values(bit with_samples = 1'b1);
  rd_expect(16'(RDM_ID), RDM_ID_VALUE, "ID");
  rd_expect(16'(RDM_BUILD),
            (32'(POOL_PAGES) << RDM_BUILD_PAGES_SHIFT) | (32'(RATE_BUDGET) << RDM_BUILD_RATE_SHIFT) |
            32'(NUM_CH),
            "BUILD");
  rd_expect(16'(RDM_IRQ_STATUS), RDM_IRQ_STATUS_RESET, "IRQ_STATUS");
  rd_expect(16'(RDM_IRQ_ENABLE), RDM_IRQ_ENABLE_RESET, "IRQ_ENABLE");
  if (with_samples) begin
    rd_expect(16'(RDM_SAMPLE_COUNT), RDM_SAMPLE_COUNT_RESET, "SAMPLE_COUNT");
  end
  rd_expect(16'(RDM_RATE_USED), RDM_RATE_USED_RESET, "RATE_USED");
  rd_expect(16'(RDM_PAGES_USED), RDM_PAGES_USED_RESET, "PAGES_USED");
  rd_expect(16'(RDM_DROP_COUNT), RDM_DROP_COUNT_RESET, "DROP_COUNT");
  rd_expect(16'(RDM_OVERRUN_COUNT), RDM_OVERRUN_COUNT_RESET, "OVERRUN_COUNT");
  rd_expect(16'(RDM_APPLY_BUSY_LO), RDM_APPLY_BUSY_LO_RESET, "APPLY_BUSY_LO");
  rd_expect(16'(RDM_APPLY_BUSY_HI), RDM_APPLY_BUSY_HI_RESET, "APPLY_BUSY_HI");
  for (int ch = 0; ch < NUM_CH; ch++) begin
    rd_expect(ch_reg(ch, RDM_CH_STATE), RDM_CH_STATE_RESET, "STATE");
    rd_expect(ch_reg(ch, RDM_CH_RESTART_STAMP), RDM_CH_RESTART_STAMP_RESET, "RESTART_STAMP");
    rd_expect(ch_reg(ch, RDM_CH_COMMIT_STAMP), RDM_CH_COMMIT_STAMP_RESET, "COMMIT_STAMP");
    rd_expect(ch_reg(ch, RDM_CH_PARK_STAMP), RDM_CH_PARK_STAMP_RESET, "PARK_STAMP");
    rd_expect(ch_reg(ch, RDM_CH_QUOTA), RDM_CH_QUOTA_RESET, "QUOTA");
    rd_expect(ch_reg(ch, RDM_CH_BURST_COUNT), RDM_CH_BURST_COUNT_RESET, "BURST_COUNT");
    rd_expect(ch_reg(ch, RDM_CH_FALSE_ALARMS), RDM_CH_FALSE_ALARMS_RESET, "FALSE_ALARMS");
    rd_expect(ch_reg(ch, RDM_CH_FADE_ONSETS), RDM_CH_FADE_ONSETS_RESET, "FADE_ONSETS");
  end
endtask

// APB ERRORS
task automatic case_apb_errors();
  logic [31:0] data;
  bit          err;
  rd(16'h0030, data, 1'b1);
  rd(16'h0FFC, data, 1'b1);
  rd(16'h3000, data, 1'b1);
  rd(16'h3FFC, data, 1'b1);
  rd(ch_reg(NUM_CH, 0), data, 1'b1);
  rd(ch_reg(0, 32'h30), data, 1'b1);
  rd(ch_reg(0, 32'h3C), data, 1'b1);
  rd(ch_reg(0, 32'h60), data, 1'b1);
  rd(ch_reg(1, 32'h7C), data, 1'b1);
  rd(16'hFFFC, data, 1'b1);
  wr(16'(RDM_ID), 32'h1, 1'b1, "read-only ID");
  wr(16'(RDM_BUILD), 32'h1, 1'b1, "read-only BUILD");
  wr(16'(RDM_SAMPLE_COUNT), 32'h1, 1'b1, "read-only SAMPLE_COUNT");
  wr(16'(RDM_RATE_USED), 32'h1, 1'b1, "read-only RATE_USED");
  wr(16'(RDM_PAGES_USED), 32'h1, 1'b1, "read-only PAGES_USED");
  wr(16'(RDM_APPLY_BUSY_LO), 32'h1, 1'b1, "read-only BUSY_LO");
  wr(16'(RDM_APPLY_BUSY_HI), 32'h1, 1'b1, "read-only BUSY_HI");
  wr(ch_reg(0, RDM_CH_STATE), 32'h1, 1'b1, "read-only STATE");
  wr(ch_reg(0, RDM_CH_RESTART_STAMP), 32'h1, 1'b1, "read-only RESTART_STAMP");
  wr(ch_reg(0, RDM_CH_COMMIT_STAMP), 32'h1, 1'b1, "read-only COMMIT_STAMP");
  wr(ch_reg(0, RDM_CH_PARK_STAMP), 32'h1, 1'b1, "read-only PARK_STAMP");
  wr(ch_reg(0, RDM_CH_QUOTA), 32'h1, 1'b1, "read-only QUOTA");
  wr(16'h0030, 32'h1, 1'b1, "unmapped");
  apb(1'b1, 16'(RDM_IRQ_ENABLE), 32'h1F, data, err, 4'h7);
  check(err, "partial strobe write accepted");
  rd_expect(16'(RDM_IRQ_ENABLE), 32'h0, "IRQ_ENABLE after refused write");
  apb(1'b1, ch_reg(0, RDM_SH_FREQ), 32'h1234, data, err, 4'h1);
  check(err, "partial strobe shadow write accepted");
  command(NUM_CH, 1'b0, 1'b1, "channel past NUM_CH");
  wr(16'(RDM_COMMAND), 32'h0000_0300, 1'b1, "both COMMIT and FLUSH");
  wr(16'(RDM_COMMAND), 32'h0000_0000, 1'b1, "neither COMMIT nor FLUSH");
  rd_expect(16'(RDM_IRQ_STATUS), RDM_IRQ_COMMIT_REFUSED, "COMMIT_REFUSED after refused commands");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
  rd_expect(16'(RDM_COMMAND), 32'h0, "COMMAND reads zero");
  wr(16'(RDM_IRQ_ENABLE), 32'hFFFF_FFFF);
  rd_expect(16'(RDM_IRQ_ENABLE), RDM_IRQ_ALL, "IRQ_ENABLE bits 31:5 read zero");
  wr(16'(RDM_IRQ_ENABLE), 32'h0);
  // shadow words store every bit
  wr(ch_reg(NUM_CH - 1, RDM_SH_POST_HI), 32'hA5A5_5A5A);
  rd_expect(ch_reg(NUM_CH - 1, RDM_SH_POST_HI), 32'hA5A5_5A5A, "shadow read back");
endtask

// BANKS
task automatic case_first_cycle_coef();
  logic [31:0] data;
  wr(coef_reg(0, 5), 32'h0002_0001, 1'b0, "coefficient write in the first cycle after reset");
  rd(coef_reg(0, 5), data);
  check(data == 32'hFFFE_0001, $sformatf(
        "coefficient read back %h, expected sign-extended FFFE0001", data));
endtask

task automatic case_bank_locks();
  wr(coef_reg(1, 0), 32'h100, 1'b1, "bank named by active sets");
  wr(coef_reg(5, 0), 32'h100, 1'b0, "free bank");
  wr(ch_reg(0, RDM_SH_CTRL),
     mirror[0][0] & ~RDM_SH_CTRL_BANK_MASK | (32'd5 << RDM_SH_CTRL_BANK_SHIFT));
  wr(coef_reg(5, 1), 32'h100, 1'b1, "bank named by a shadow set");
  wr(ch_reg(0, RDM_SH_CTRL), mirror[0][0]);
  wr(coef_reg(5, 1), 32'h100, 1'b0, "bank no longer named");
endtask

// ADMISSION
task automatic case_admission();
  logic [31:0] data;
  for (int ch = 0; ch < NUM_CH - 1; ch++) begin
    write_set(ch, 1'b1, RDM_RATE_4800, 1, 15);
    apply_and_wait(ch);
    rd_expect(ch_reg(ch, RDM_CH_RESTART_STAMP), inject_stamp[ch] + 1, "RESTART_STAMP");
    rd_expect(ch_reg(ch, RDM_CH_QUOTA), 32'd16, "QUOTA");
  end
  wait_cycles(3 * NUM_CH);
  rd_expect(16'(RDM_RATE_USED), 32'd14, "RATE_USED with seven channels");
  rd_expect(16'(RDM_PAGES_USED), 32'd112, "PAGES_USED with seven channels");

  // one over the rate budget, then one over the pool
  write_set(NUM_CH - 1, 1'b1, RDM_RATE_9600, 1, 15);
  command(NUM_CH - 1, 1'b0, 1'b1, "rate one unit over");
  write_set(NUM_CH - 1, 1'b1, RDM_RATE_4800, 1, 16);
  check(quota_of(16, 16, 16) == 17, "quota formula");
  command(NUM_CH - 1, 1'b0, 1'b1, "pages one over");
  write_set(NUM_CH - 1, 1'b1, RDM_RATE_4800, 1, 15, 4, 4, 16, 2);
  command(NUM_CH - 1, 1'b1, 1'b1, "R·C below L_post + W");
  write_set(NUM_CH - 1, 1'b1, RDM_RATE_4800, 1, 15, 16, 16, 7, 2);
  command(NUM_CH - 1, 1'b0, 1'b1, "postamble shorter than 8");
  write_set(NUM_CH - 1, 1'b1, 3, 1, 15);
  command(NUM_CH - 1, 1'b0, 1'b1, "rate field 3");
  write_set(NUM_CH - 1, 1'b1, RDM_RATE_4800, 1, 15);
  wr(ch_reg(NUM_CH - 1, RDM_SH_FADE_THR), 32'd6000);
  mirror[NUM_CH-1][3] = 32'd6000;
  command(NUM_CH - 1, 1'b0, 1'b1, "fade threshold above detect threshold");
  rd_expect(ch_reg(NUM_CH - 1, RDM_CH_STATE), 32'h0, "refused commands leave the state");

  // exactly at both limits
  write_set(NUM_CH - 1, 1'b1, RDM_RATE_4800, 1, 15);
  apply_and_wait(NUM_CH - 1);
  wait_cycles(3 * NUM_CH);
  rd_expect(16'(RDM_RATE_USED), 32'(RATE_BUDGET), "RATE_USED at the budget");
  rd_expect(16'(RDM_PAGES_USED), 32'(POOL_PAGES), "PAGES_USED at the pool");
  rd(16'(RDM_IRQ_STATUS), data);
  check((data & RDM_IRQ_COMMIT_REFUSED) != 0 && (data & RDM_IRQ_APPLY_DONE) != 0,
        "refused and done causes");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// APPLY PATHS
task automatic report_after(int unsigned ch, int signed back);
  int unsigned stamp;
  @(negedge clk);
  while (sched.sample_valid) @(negedge clk);
  stamp = tb_count - back;
  expect_flush[ch] = 1'b0;
  expect_valid[ch] = 1'b1;
  expect_inject[ch] = (tb_count > stamp + D_APPLY) ? tb_count : stamp + D_APPLY;
  park_report(ch, stamp);
  park_stamp_sent[ch] = stamp;
endtask

task automatic case_apply_paths();
  logic [31:0] data;

  // commit on an enabled channel: park report, then n_p + D_APPLY
  commit_expect(1, 1'b0, 1'b1);
  rd_expect(ch_reg(1, RDM_CH_STATE), 32'h10 | (32'd1 << 5) | (32'd1 << 8) | RDM_APPLY_WAIT_IDLE,
            "WAIT_IDLE");
  check(park.req[1] && park.commit_stamp[1] == STAMP_W'(last_command_stamp),
        "park request and stamp");
  wr(ch_reg(1, RDM_SH_FREQ), 32'h55, 1'b1, "shadow write in WAIT_IDLE");
  command(1, 1'b0, 1'b1, "commit in WAIT_IDLE");
  rd_expect(16'(RDM_APPLY_BUSY_LO), 32'h2, "APPLY_BUSY_LO");
  wait_cycles(5 * spacing);
  report_after(1, 3);
  rd_expect(ch_reg(1, RDM_CH_STATE), 32'h10 | (32'd1 << 5) | (32'd1 << 8) | RDM_APPLY_WAIT_INJECT,
            "WAIT_INJECT");
  command(1, 1'b1, 1'b1, "flush in WAIT_INJECT");
  wr(ch_reg(1, RDM_SH_FREQ), 32'h55, 1'b1, "shadow write in WAIT_INJECT");
  wait_state(1, RDM_APPLY_IDLE);
  rd_expect(ch_reg(1, RDM_CH_PARK_STAMP), park_stamp_sent[1], "PARK_STAMP");
  rd_expect(ch_reg(1, RDM_CH_RESTART_STAMP), park_stamp_sent[1] + D_APPLY + 1,
            "RESTART_STAMP after park");

  // late report: INTERNAL_OVERFLOW and the next sample
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
  commit_expect(2, 1'b0, 1'b1);
  wait_cycles((D_APPLY + 8) * spacing);
  report_after(2, D_APPLY + 4);
  wait_state(2, RDM_APPLY_IDLE);
  rd(16'(RDM_IRQ_STATUS), data);
  check((data & RDM_IRQ_INTERNAL_OVERFLOW) != 0, "late report sets INTERNAL_OVERFLOW");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);

  // flush in WAIT_IDLE replaces the commit with the frozen set, and a later report is ignored
  wr(ch_reg(3, RDM_SH_CTRL),
     mirror[3][0] & ~RDM_SH_CTRL_BANK_MASK | (32'd2 << RDM_SH_CTRL_BANK_SHIFT));
  mirror[3][0] = mirror[3][0] & ~RDM_SH_CTRL_BANK_MASK | (32'd2 << RDM_SH_CTRL_BANK_SHIFT);
  commit_expect(3, 1'b0, 1'b1);
  wait_cycles(3 * spacing);
  wr(ch_reg(3, RDM_SH_CTRL), mirror[3][0] & ~RDM_SH_CTRL_BANK_MASK, 1'b1,
     "shadow write after the commit");
  commit_expect(3, 1'b1, 1'b1);
  park_report(3, tb_count);
  wait_state(3, RDM_APPLY_IDLE);
  rd_expect(ch_reg(3, RDM_CH_PARK_STAMP), 32'h0, "PARK_STAMP after an ignored report");
  rd_expect(ch_reg(3, RDM_CH_RESTART_STAMP), inject_stamp[3] + 1, "RESTART_STAMP after flush");
  rd_expect(ch_reg(3, RDM_CH_STATE), 32'h10 | (32'd1 << 5) | (32'd2 << 8),
            "flush applied the committed bank");

  // IN_FLIGHT refuses everything
  items_hold = 1'b1;
  commit_expect(4, 1'b1, 1'b1);
  while (expect_valid[4]) @(posedge clk);
  rd(ch_reg(4, RDM_CH_STATE), data);
  check((data & RDM_CH_STATE_APPLY_MASK) == RDM_APPLY_IN_FLIGHT,
        "IN_FLIGHT while the marker is held");
  command(4, 1'b1, 1'b1, "flush in IN_FLIGHT");
  command(4, 1'b0, 1'b1, "commit in IN_FLIGHT");
  wr(ch_reg(4, RDM_SH_CTRL), mirror[4][0], 1'b1, "shadow write in IN_FLIGHT");
  items_hold = 1'b0;
  wait_state(4, RDM_APPLY_IDLE);
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// PARK REPORT AND FLUSH
// A park report pulsed during the access phase of a command: in its first cycle, a given number
// of cycles later, or in the cycle PREADY is high.
typedef enum {
  REPORT_FIRST,
  REPORT_LATER,
  REPORT_AT_READY
} report_at_e;

task automatic report_in_access(int unsigned ch, int unsigned stamp, report_at_e at,
                                int unsigned later = 0);
  wait (psel && penable);
  if (at == REPORT_LATER) begin
    repeat (later) @(posedge clk);
    #1;
  end else if (at == REPORT_AT_READY) begin
    do @(negedge clk); while (!pready);
  end
  park.report_valid = 1'b1;
  park.report_ch    = CH_W'(ch);
  park.report_stamp = STAMP_W'(stamp);
  @(posedge clk);
  #1;
  park.report_valid = 1'b0;
endtask

// The channel waits in WAIT_IDLE, and the command meets its park report.
task automatic race_case(int unsigned ch, logic [31:0] command_word, report_at_e at,
                         int unsigned later, bit exp_err, bit report_taken, string what);
  logic        [31:0] data;
  bit                 err;
  int unsigned        stamp;
  commit_expect(ch, 1'b0, 1'b1);
  wait_cycles(2 * spacing);
  @(negedge clk);
  while (sched.sample_valid) @(negedge clk);
  stamp = tb_count - 2;
  if (report_taken) begin
    expect_valid[ch]  = 1'b1;
    expect_flush[ch]  = 1'b0;
    expect_inject[ch] = stamp + D_APPLY;
  end
  fork
    apb(1'b1, 16'(RDM_COMMAND), command_word, data, err);
    report_in_access(ch, stamp, at, later);
  join
  check(err == exp_err, $sformatf("%s: PSLVERR %0d, expected %0d", what, err, exp_err));
  if (!err) begin
    last_command_stamp = apb_done_count;
    expect_valid[ch]   = 1'b1;
    expect_flush[ch]   = 1'b1;
    expect_inject[ch]  = apb_done_count;
  end
  wait_state(ch, RDM_APPLY_IDLE);
  check(!expect_valid[ch], $sformatf("%s: marker still expected", what));
  if (report_taken) begin
    rd_expect(ch_reg(ch, RDM_CH_PARK_STAMP), stamp, {what, ": PARK_STAMP"});
    rd_expect(ch_reg(ch, RDM_CH_RESTART_STAMP), stamp + D_APPLY + 1, {what, ": RESTART_STAMP"});
  end else begin
    rd_expect(ch_reg(ch, RDM_CH_RESTART_STAMP), last_command_stamp + 1, {what, ": RESTART_STAMP"});
  end
endtask

task automatic case_report_races();
  int unsigned injections_before;
  logic [31:0] data;
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);

  // a refused FLUSH takes nothing from the channel named by its low bits, nor from its own
  injections_before = injections;
  race_case(5, 32'(5 + NUM_CH) | RDM_COMMAND_FLUSH, REPORT_AT_READY, 0, 1'b1, 1'b1,
            "flush past NUM_CH");
  race_case(5, 32'(5) | RDM_COMMAND_FLUSH | RDM_COMMAND_COMMIT, REPORT_AT_READY, 0, 1'b1, 1'b1,
            "flush with both bits");

  // an accepted FLUSH meets the report in its first cycle, later, and in its PREADY cycle
  race_case(5, 32'(5) | RDM_COMMAND_FLUSH, REPORT_FIRST, 0, 1'b1, 1'b1,
            "report in the first cycle of a flush");
  race_case(7, 32'(7) | RDM_COMMAND_FLUSH, REPORT_LATER, 3, 1'b1, 1'b1, "report during a flush");
  race_case(7, 32'(7) | RDM_COMMAND_FLUSH, REPORT_AT_READY, 0, 1'b0, 1'b0,
            "report with the flush's PREADY");
  check(injections - injections_before == 5, $sformatf(
        "%0d markers for five applies", injections - injections_before));
  rd(16'(RDM_IRQ_STATUS), data);
  check((data & RDM_IRQ_INTERNAL_OVERFLOW) == 0, "no overflow from the races");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// OUTPUT WITH A LIVE SINK
task automatic case_live_sink(int unsigned bursts, int unsigned percent);
  int unsigned delivered_before = board.delivered;
  ready_percent = percent;
  item_gap      = 2;
  send_interleaved(bursts, 300, NUM_CH);
  wait_drained();
  board.flush_remaining();
  check(board.skipped == 0, $sformatf("%0d bursts dropped with a live sink", board.skipped));
  check(board.delivered - delivered_before == bursts, $sformatf(
        "%0d of %0d bursts delivered", board.delivered - delivered_before, bursts));
  item_gap = 0;
endtask

// STALLED SINK, DROPS AND HELD PAGES
task automatic case_stall();
  logic [31:0] data;
  sink_hold = 1'b1;
  for (int burst = 0; burst < 4; burst++) begin
    send_burst(0, 1264, 0);
  end
  send_burst(1, 40, 1);
  wait_items_done();
  check(drops_on[0] == 1 && drops_seen == 1, $sformatf(
        "drops %0d on channel 0, %0d in all", drops_on[0], drops_seen));
  rd_expect(ch_reg(0, RDM_CH_QUOTA), (32'd15 << 16) | 32'd16, "QUOTA with 15 pages held");
  rd_expect(16'(RDM_DROP_COUNT), 32'd1, "DROP_COUNT");
  rd(16'(RDM_IRQ_STATUS), data);
  check((data & RDM_IRQ_BURST_DROPPED) != 0, "BURST_DROPPED set");

  // shrink channel 0 below what it holds: it is still charged its held pages
  write_set(0, 1'b1, RDM_RATE_4800, 1, 1);
  commit_expect(0, 1'b0, 1'b1);
  wait_cycles(2 * spacing);
  report_after(0, 1);
  wait_state(0, RDM_APPLY_IDLE);
  wait_cycles(3 * NUM_CH);
  rd_expect(16'(RDM_PAGES_USED), 32'(POOL_PAGES - 16 + 15), "PAGES_USED charges held pages");
  write_set(1, 1'b1, RDM_RATE_4800, 1, 17);
  command(1, 1'b0, 1'b1, "pool one over with held pages charged");
  write_set(1, 1'b1, RDM_RATE_4800, 1, 15);

  // the drop flag survives a flush
  commit_expect(0, 1'b1, 1'b1);
  wait_state(0, RDM_APPLY_IDLE);
  sink_hold     = 1'b0;
  ready_percent = 70;
  wait_drained();
  rd_expect(ch_reg(0, RDM_CH_QUOTA), 32'd3, "QUOTA after the drain");
  send_burst(0, 20, 3);
  wait_drained();
  board.flush_remaining();
  check(board.skipped == 1 && board.skipped_on[0] == 1, $sformatf(
        "%0d bursts missing, %0d on channel 0, expected the one dropped",
        board.skipped,
        board.skipped_on[0]
        ));
  check(board.errors == 0, "scoreboard clean after the stall");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
  wr(16'(RDM_DROP_COUNT), 32'h0);
  rd_expect(16'(RDM_DROP_COUNT), 32'h0, "DROP_COUNT cleared");
endtask

// COUNTERS
task automatic case_counters();
  for (int ch = 0; ch < NUM_CH; ch++) begin
    rd_expect(ch_reg(ch, RDM_CH_BURST_COUNT), board.delivered_on[ch], "BURST_COUNT");
    rd_expect(ch_reg(ch, RDM_CH_FALSE_ALARMS), board.false_alarms_on[ch], "FALSE_ALARMS");
  end
  for (int count = 0; count < 3; count++) begin
    fade_event(2);
  end
  fade_event(5);
  wait_cycles(4);
  rd_expect(ch_reg(2, RDM_CH_FADE_ONSETS), 32'd3, "FADE_ONSETS");
  rd_expect(ch_reg(5, RDM_CH_FADE_ONSETS), 32'd1, "FADE_ONSETS");

  // read meets an increment: the read returns the count before it
  event_in_first_cycle = 1'b1;
  event_ch             = 2;
  rd_expect(ch_reg(2, RDM_CH_FADE_ONSETS), 32'd3, "read against an increment");
  rd_expect(ch_reg(2, RDM_CH_FADE_ONSETS), 32'd4, "count after the increment");

  // clear meets an increment: the count becomes 1
  event_in_first_cycle = 1'b1;
  wr(ch_reg(2, RDM_CH_FADE_ONSETS), 32'h0);
  rd_expect(ch_reg(2, RDM_CH_FADE_ONSETS), 32'd1, "clear against an increment");
  wr(ch_reg(5, RDM_CH_FADE_ONSETS), 32'h0);
  rd_expect(ch_reg(5, RDM_CH_FADE_ONSETS), 32'd0, "cleared");
  wr(ch_reg(0, RDM_CH_BURST_COUNT), 32'h0);
  rd_expect(ch_reg(0, RDM_CH_BURST_COUNT), 32'd0, "BURST_COUNT cleared");

  // the same rules on a global counter
  rd_expect(16'(RDM_OVERRUN_COUNT), 32'd2, "OVERRUN_COUNT from the two pulses");
  event_in_first_cycle = 1'b1;
  rd_expect(16'(RDM_OVERRUN_COUNT), 32'd2, "global read against an increment");
  rd_expect(16'(RDM_OVERRUN_COUNT), 32'd3, "global count after the increment");
  event_in_first_cycle = 1'b1;
  wr(16'(RDM_OVERRUN_COUNT), 32'h0);
  rd_expect(16'(RDM_OVERRUN_COUNT), 32'd1, "global clear against an increment");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// FALSE ALARMS AT THE CLOSE
// A false alarm counts when its CLOSE reaches the output unit, before its status word is
// presented, so a stalled sink neither delays its count nor, by a drop, loses it.
task automatic case_stalled_alarms();
  logic [31:0] alarms_before;
  logic [31:0] bursts_before;
  logic [31:0] drops_before;
  int unsigned drops_seen_before;
  int unsigned skipped_before;
  ready_percent = 100;
  wait_drained();
  board.flush_remaining();

  // closed while the sink is stalled: counted by the time its status word waits
  rd(ch_reg(3, RDM_CH_FALSE_ALARMS), alarms_before);
  rd(ch_reg(3, RDM_CH_BURST_COUNT), bursts_before);
  sink_hold = 1'b1;
  send_burst(3, 40, END_NO_POSTAMBLE);
  while (!m_axis_tvalid) @(posedge clk);
  check(m_axis_tuser[6] && m_axis_tuser[5:0] == 6'd3, "status word of the channel 3 burst waits");
  rd_expect(ch_reg(3, RDM_CH_FALSE_ALARMS), alarms_before + 1,
            "FALSE_ALARMS with the sink stalled");
  rd_expect(ch_reg(3, RDM_CH_BURST_COUNT), bursts_before, "BURST_COUNT with the sink stalled");
  wait_cycles(500);
  check(m_axis_tvalid && m_axis_tuser[6], "status word still waits");
  rd_expect(ch_reg(3, RDM_CH_FALSE_ALARMS), alarms_before + 1, "FALSE_ALARMS later in the stall");
  sink_hold = 1'b0;
  wait_drained();
  rd_expect(ch_reg(3, RDM_CH_FALSE_ALARMS), alarms_before + 1, "FALSE_ALARMS after the delivery");
  rd_expect(ch_reg(3, RDM_CH_BURST_COUNT), bursts_before + 1, "BURST_COUNT after the delivery");

  // counts are kept across a flush, a disable and the enable after it
  commit_expect(3, 1'b1, 1'b1);
  wait_state(3, RDM_APPLY_IDLE);
  write_set(3, 1'b0, RDM_RATE_4800, 1, 15);
  commit_expect(3, 1'b1, 1'b1);
  wait_state(3, RDM_APPLY_IDLE);
  rd_expect(ch_reg(3, RDM_CH_FALSE_ALARMS), alarms_before + 1,
            "FALSE_ALARMS of a disabled channel");
  rd_expect(ch_reg(3, RDM_CH_BURST_COUNT), bursts_before + 1, "BURST_COUNT of a disabled channel");
  write_set(3, 1'b1, RDM_RATE_4800, 1, 15);
  apply_and_wait(3);
  rd_expect(ch_reg(3, RDM_CH_FALSE_ALARMS), alarms_before + 1, "FALSE_ALARMS after the enable");
  rd_expect(ch_reg(3, RDM_CH_BURST_COUNT), bursts_before + 1, "BURST_COUNT after the enable");

  // a LOST burst dropped at a stalled sink: FALSE_ALARMS and DROP_COUNT, not BURST_COUNT
  rd(ch_reg(4, RDM_CH_FALSE_ALARMS), alarms_before);
  rd(ch_reg(4, RDM_CH_BURST_COUNT), bursts_before);
  rd(16'(RDM_DROP_COUNT), drops_before);
  drops_seen_before = drops_on[4];
  skipped_before    = board.skipped_on[4];
  sink_hold = 1'b1;
  for (int burst = 0; burst < 3; burst++) begin
    send_burst(4, 1264, END_NORMAL);
  end
  send_burst(4, 1264, END_LOST);
  wait_items_done();
  check(drops_on[4] == drops_seen_before + 1, $sformatf(
        "%0d drops on channel 4, expected one", drops_on[4] - drops_seen_before));
  rd_expect(ch_reg(4, RDM_CH_FALSE_ALARMS), alarms_before + 1, "FALSE_ALARMS of a dropped burst");
  rd_expect(ch_reg(4, RDM_CH_BURST_COUNT), bursts_before, "BURST_COUNT in the stall");
  rd_expect(16'(RDM_DROP_COUNT), drops_before + 1, "DROP_COUNT of the dropped false alarm");
  sink_hold = 1'b0;
  wait_drained();
  board.flush_remaining();
  check(board.skipped_on[4] == skipped_before + 1, "one channel 4 burst missing from the stream");
  rd_expect(ch_reg(4, RDM_CH_FALSE_ALARMS), alarms_before + 1, "FALSE_ALARMS after the drain");
  rd_expect(ch_reg(4, RDM_CH_BURST_COUNT), bursts_before + 3, "BURST_COUNT of the three delivered");
  rd_expect(16'(RDM_DROP_COUNT), drops_before + 1, "DROP_COUNT after the drain");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// CLOSE EVENTS EVERY CYCLE
// Each round opens a burst on every channel and then closes them all in consecutive cycles,
// while the host reads and clears FALSE_ALARMS. Channel 2 closes only false alarms, so that
// its low byte wraps. Each read must return the false alarms logged before its first access
// cycle since the first cycle of the last clear. The rounds are spaced so that the sink keeps
// up and nothing is dropped.
function automatic int unsigned alarms_between(int unsigned ch, int unsigned from,
                                               int unsigned stop);
  int unsigned count = 0;
  foreach (close_log_cycle[index]) begin
    if (close_log_ch[index] == ch && close_log_alarm[index] && close_log_cycle[index] >= from &&
        close_log_cycle[index] < stop) begin
      count++;
    end
  end
  return count;
endfunction

task automatic send_close_round(ref int unsigned alarms_sent[NUM_CH]);
  burst_c bursts[NUM_CH];
  item_t  item;
  for (int ch = 0; ch < NUM_CH; ch++) begin
    bursts[ch]       = new(ch);
    bursts[ch].cause = (ch == 2) ? $urandom_range(1, 2) : $urandom_range(0, 3);
    item             = blank_item(ch);
    item.item        = OITEM_OPEN;
    items.push_back(item);
  end
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if ($urandom_range(0, 1) == 0) begin
      item      = blank_item(ch);
      item.item = OITEM_PAY;
      item.bits = 2'($urandom());
      items.push_back(item);
      bursts[ch].symbols.push_back(item.bits);
      bursts[ch].fades.push_back(1'b0);
      bursts[ch].misses.push_back(1'b0);
    end
  end
  for (int ch = 0; ch < NUM_CH; ch++) begin
    item       = blank_item(ch);
    item.item  = OITEM_CLOSE;
    item.cause = bursts[ch].cause;
    items.push_back(item);
    board.close(bursts[ch]);
    alarms_sent[ch] += (bursts[ch].cause == 1 || bursts[ch].cause == 2);
  end
endtask

task automatic case_close_every_cycle(int unsigned rounds);
  int unsigned        cleared_at        [NUM_CH];
  int unsigned        alarms_sent       [NUM_CH];
  logic        [31:0] bursts_before     [NUM_CH];
  int unsigned        delivered_before  [NUM_CH];
  logic        [31:0] drops_before;
  int unsigned        drops_seen_before;
  bit                 running = 1'b1;
  logic        [31:0] data;
  wait_drained();
  board.flush_remaining();
  close_log_cycle.delete();
  close_log_ch.delete();
  close_log_alarm.delete();
  close_run_max = 0;
  for (int ch = 0; ch < NUM_CH; ch++) begin
    wr(ch_reg(ch, RDM_CH_FALSE_ALARMS), 32'h0);
    cleared_at[ch]  = apb_first_cycle;
    alarms_sent[ch] = 0;
    rd(ch_reg(ch, RDM_CH_BURST_COUNT), bursts_before[ch]);
    delivered_before[ch] = board.delivered_on[ch];
  end
  rd(16'(RDM_DROP_COUNT), drops_before);
  drops_seen_before = drops_seen;
  ready_percent     = 100;
  fork
    begin
      for (int unsigned round = 0; round < rounds; round++) begin
        send_close_round(alarms_sent);
        wait_items_done();
        wait_cycles(32);
      end
      running = 1'b0;
    end
    begin
      while (running) begin
        int unsigned ch = $urandom_range(0, NUM_CH - 1);
        if ($urandom_range(0, 9) == 0 && ch != 2) begin
          wr(ch_reg(ch, RDM_CH_FALSE_ALARMS), 32'h0);
          cleared_at[ch] = apb_first_cycle;
        end else begin
          rd(ch_reg(ch, RDM_CH_FALSE_ALARMS), data);
          check(data == alarms_between(ch, cleared_at[ch], apb_first_cycle), $sformatf(
                "channel %0d FALSE_ALARMS %0d under closes every cycle, expected %0d",
                ch,
                data,
                alarms_between(
                    ch, cleared_at[ch], apb_first_cycle
                )
                ));
        end
      end
    end
  join
  wait_drained();
  board.flush_remaining();
  check(drops_seen == drops_seen_before, $sformatf(
        "%0d bursts dropped in the close rounds", drops_seen - drops_seen_before));
  check(close_log_cycle.size() == rounds * NUM_CH, $sformatf(
        "%0d close events for %0d bursts", close_log_cycle.size(), rounds * NUM_CH));
  check(close_run_max >= NUM_CH, $sformatf("longest run of close events %0d cycles", close_run_max
        ));
  for (int ch = 0; ch < NUM_CH; ch++) begin
    check(alarms_between(ch, 0, cycle) == alarms_sent[ch], $sformatf(
          "channel %0d: %0d false alarm closes reported, %0d sent",
          ch,
          alarms_between(
              ch, 0, cycle
          ),
          alarms_sent[ch]
          ));
    rd_expect(ch_reg(ch, RDM_CH_FALSE_ALARMS), alarms_between(ch, cleared_at[ch], cycle),
              "FALSE_ALARMS after the run");
    rd_expect(ch_reg(ch, RDM_CH_BURST_COUNT),
              bursts_before[ch] + board.delivered_on[ch] - delivered_before[ch],
              "BURST_COUNT after the run");
  end
  rd_expect(ch_reg(2, RDM_CH_FALSE_ALARMS), alarms_sent[2],
            "channel 2 FALSE_ALARMS, never cleared");
  check(alarms_sent[2] > 256, "channel 2 low byte wrapped");
  rd_expect(16'(RDM_DROP_COUNT), drops_before + drops_seen - drops_seen_before,
            "DROP_COUNT after the run");
  rd(16'(RDM_IRQ_STATUS), data);
  check((data & RDM_IRQ_INTERNAL_OVERFLOW) == 0, "INTERNAL_OVERFLOW after closes every cycle");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// COUNTER EVENTS EVERY CYCLE
// Fade onsets and overruns arrive in every cycle while the host reads and clears. Each expected
// value counts the events before the first access cycle, from the first cycle of the last clear.
int unsigned fade_log_cycle[$];
int unsigned fade_log_ch[$];
int unsigned overrun_cycles[$];

function automatic int unsigned fades_between(int unsigned ch, int unsigned from,
                                              int unsigned stop);
  int unsigned count = 0;
  foreach (fade_log_cycle[index]) begin
    if (fade_log_ch[index] == ch && fade_log_cycle[index] >= from && fade_log_cycle[index] < stop) begin
      count++;
    end
  end
  return count;
endfunction

function automatic int unsigned overruns_between(int unsigned from, int unsigned stop);
  int unsigned count = 0;
  foreach (overrun_cycles[index]) begin
    if (overrun_cycles[index] >= from && overrun_cycles[index] < stop) begin
      count++;
    end
  end
  return count;
endfunction

task automatic case_events_every_cycle(int unsigned cycles);
  int unsigned        cleared_at         [NUM_CH];
  int unsigned        overrun_cleared_at;
  bit                 running = 1'b1;
  logic        [31:0] data;
  fade_log_cycle.delete();
  fade_log_ch.delete();
  overrun_cycles.delete();
  for (int ch = 0; ch < NUM_CH; ch++) begin
    wr(ch_reg(ch, RDM_CH_FADE_ONSETS), 32'h0);
  end
  wr(16'(RDM_OVERRUN_COUNT), 32'h0);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    rd_expect(ch_reg(ch, RDM_CH_FADE_ONSETS), 32'd0, "FADE_ONSETS before the run");
    cleared_at[ch] = cycle;
  end
  overrun_cleared_at = cycle;
  fork
    begin
      // channel 2 takes half the events, so that its low byte wraps several times
      for (int unsigned step = 0; step < cycles; step++) begin
        int unsigned ch = ($urandom_range(0, 1) == 0) ? 2 : $urandom_range(0, NUM_CH - 1);
        @(posedge clk);
        #1;
        evt.fade_onset = 1'b1;
        evt.fade_ch    = CH_W'(ch);
        sched.overrun  = 1'b1;
        fade_log_cycle.push_back(cycle);
        fade_log_ch.push_back(ch);
        overrun_cycles.push_back(cycle);
      end
      @(posedge clk);
      #1;
      evt.fade_onset = 1'b0;
      sched.overrun  = 1'b0;
      running        = 1'b0;
    end
    begin
      while (running) begin
        int unsigned ch = $urandom_range(0, NUM_CH - 1);
        int unsigned pick = $urandom_range(0, 9);
        if (pick == 0) begin
          wr(ch_reg(ch, RDM_CH_FADE_ONSETS), 32'h0);
          cleared_at[ch] = apb_first_cycle;
        end else if (pick == 1) begin
          rd(16'(RDM_OVERRUN_COUNT), data);
          check(data == overruns_between(overrun_cleared_at, apb_first_cycle), $sformatf(
                "OVERRUN_COUNT %0d, expected %0d",
                data,
                overruns_between(
                    overrun_cleared_at, apb_first_cycle
                )
                ));
        end else if (pick == 2) begin
          wr(16'(RDM_OVERRUN_COUNT), 32'h0);
          overrun_cleared_at = apb_first_cycle;
        end else begin
          rd(ch_reg(ch, RDM_CH_FADE_ONSETS), data);
          check(data == fades_between(ch, cleared_at[ch], apb_first_cycle), $sformatf(
                "channel %0d FADE_ONSETS %0d under events every cycle, expected %0d",
                ch,
                data,
                fades_between(
                    ch, cleared_at[ch], apb_first_cycle
                )
                ));
        end
      end
    end
  join
  wait_cycles(8);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    rd_expect(ch_reg(ch, RDM_CH_FADE_ONSETS), fades_between(ch, cleared_at[ch], cycle),
              "FADE_ONSETS after the run");
  end
  rd_expect(16'(RDM_OVERRUN_COUNT), overruns_between(overrun_cleared_at, cycle),
            "OVERRUN_COUNT after the run");
  check(fades_between(2, 0, cycle) > 512, "channel 2 low byte wrapped");
  rd(16'(RDM_IRQ_STATUS), data);
  check((data & RDM_IRQ_INTERNAL_OVERFLOW) == 0, "INTERNAL_OVERFLOW after events every cycle");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// INTERRUPT
task automatic raise(int unsigned cause);
  case (cause)
    IRQ_APPLY_DONE: begin
      commit_expect(6, 1'b1, 1'b1);
      wait_state(6, RDM_APPLY_IDLE);
    end
    IRQ_COMMIT_REFUSED: wr(16'(RDM_COMMAND), 32'h0, 1'b1, "refused for irq");
    IRQ_BURST_DROPPED: begin
      sink_hold = 1'b1;
      send_burst(0, 800, 0);
      wait_items_done();
      sink_hold = 1'b0;
      wait_drained();
      board.flush_remaining();
    end
    IRQ_INPUT_OVERRUN: begin
      @(posedge clk);
      #1 sched.overrun = 1'b1;
      @(posedge clk);
      #1 sched.overrun = 1'b0;
    end
    default: begin
      @(posedge clk);
      #1 unit_overflow.out_flag = 1'b1;
      @(posedge clk);
      #1 unit_overflow.out_flag = 1'b0;
    end
  endcase
  wait_cycles(2);
endtask

task automatic case_irq();
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
  for (int cause = 0; cause < IRQ_W; cause++) begin
    logic [31:0] bit_mask = 32'd1 << cause;
    wr(16'(RDM_IRQ_ENABLE), RDM_IRQ_ALL & ~bit_mask);
    raise(cause);
    rd_expect(16'(RDM_IRQ_STATUS), bit_mask, $sformatf("cause %0d set", cause));
    check(!irq, $sformatf("irq with cause %0d masked", cause));
    wr(16'(RDM_IRQ_ENABLE), bit_mask);
    wait_cycles(1);
    check(irq, $sformatf("irq low with cause %0d enabled", cause));
    wr(16'(RDM_IRQ_STATUS), bit_mask);
    wait_cycles(1);
    check(!irq, $sformatf("irq high after cause %0d cleared", cause));
    raise(cause);
    check(irq, $sformatf("irq low after cause %0d raised again", cause));
    wr(16'(RDM_IRQ_STATUS), bit_mask);
  end
  wr(16'(RDM_IRQ_ENABLE), 32'h0);
endtask

// RESET UNDER TRAFFIC
task automatic case_reset_in_traffic();
  logic [31:0] data;
  ready_percent = 50;
  send_interleaved(20, 200, NUM_CH);
  commit_expect(1, 1'b0, 1'b1);
  fade_event(1);
  wait_cycles(400);
  rd(ch_reg(1, RDM_CH_STATE), data);
  check((data & RDM_CH_STATE_APPLY_MASK) == RDM_APPLY_WAIT_IDLE,
        "channel 1 waits for its park report at the reset");
  do_reset(4);
  delivered_total += board.delivered;
  board.clear();
  drops_seen = 0;
  rd_expect(16'(RDM_SAMPLE_COUNT), 32'h0, "SAMPLE_COUNT right after reset");
  rd_expect(16'(RDM_IRQ_STATUS), 32'h0, "IRQ_STATUS after reset");
  rd_expect(ch_reg(3, RDM_CH_STATE), 32'h0, "STATE after reset");
  rd_expect(ch_reg(3, RDM_CH_QUOTA), 32'h0, "QUOTA after reset");
  case_reset_values(1'b0);
  // every channel is disabled again, so a burst has no quota and is dropped whole
  send_burst(3, 10, 0);
  wait_items_done();
  check(drops_seen == 1 && !m_axis_tvalid, "burst on a disabled channel after reset");
endtask

// FLUSH THAT SHRINKS THE QUOTA
// A burst cut by a flush still has payload on its way to the output unit after its marker has
// issued. The sink is live and both sets are admitted, so the burst must leave whole as TRUNCATED
// whatever quota the new set brings.
task automatic case_flush_shrinks_quota();
  localparam int unsigned CH = 6;
  int unsigned drops_before;
  int unsigned delivered_before;
  burst_c      burst;
  item_t       item;

  ready_percent    = 100;
  drops_before     = drops_on[CH];
  delivered_before = board.delivered;
  write_set(CH, 1'b1, RDM_RATE_2400, 3, 32);
  apply_and_wait(CH);
  rd_expect(ch_reg(CH, RDM_CH_QUOTA), 32'(quota_of(32, 16, 16)), "QUOTA of the long set");

  // The first 300 symbols reach the output unit before the flush, which fills two pages.
  burst       = new(CH);
  burst.cause = 3;
  item        = blank_item(CH);
  item.item   = OITEM_OPEN;
  items.push_back(item);
  for (int unsigned index = 0; index < 600; index++) begin
    item      = blank_item(CH);
    item.item = OITEM_PAY;
    item.bits = 2'($urandom());
    items.push_back(item);
    burst.symbols.push_back(item.bits);
    burst.fades.push_back(1'b0);
    burst.misses.push_back(1'b0);
    if (index == 299) begin
      wait_items_done();
      items_hold = 1'b1;
    end
  end
  item       = blank_item(CH);
  item.item  = OITEM_CLOSE;
  item.cause = 3;
  items.push_back(item);
  board.close(burst);
  rd_expect(ch_reg(CH, RDM_CH_QUOTA), (32'd2 << 16) | 32'(quota_of(32, 16, 16)), "two pages held");

  // The new set needs two pages, one block of 4 by 4.
  write_set(CH, 1'b1, RDM_RATE_2400, 3, 1, 4, 4, 8, 2);
  commit_expect(CH, 1'b1, 1'b1);
  while (expect_valid[CH]) @(posedge clk);
  items_hold = 1'b0;
  wait_state(CH, RDM_APPLY_IDLE);
  wait_drained();
  board.flush_remaining();
  check(drops_on[CH] == drops_before, $sformatf(
        "channel %0d: the truncated burst was dropped (%0d drops)", CH, drops_on[CH] - drops_before
        ));
  check(board.delivered - delivered_before == 1 && board.skipped == 0, $sformatf(
        "%0d of 1 bursts delivered, %0d missing", board.delivered - delivered_before, board.skipped
        ));
  rd_expect(16'(RDM_DROP_COUNT), 32'd0, "DROP_COUNT");
endtask

// OLD BANK HELD UNTIL RETIREMENT
// The channelizer still owes outputs of the old set after the marker issues, so the bank that set
// named stays locked until the marker retires, and is free after it.
task automatic case_bank_held_until_retire();
  localparam int unsigned CH = 2;

  write_set(CH, 1'b1, RDM_RATE_2400, 6, 4);
  apply_and_wait(CH);
  wr(coef_reg(6, 0), 32'h100, 1'b1, "bank of the active set");

  write_set(CH, 1'b1, RDM_RATE_2400, 7, 4);
  items_hold = 1'b1;
  commit_expect(CH, 1'b1, 1'b1);
  while (expect_valid[CH]) @(posedge clk);
  wr(coef_reg(6, 1), 32'h100, 1'b1, "old bank after the marker issues, before it retires");
  wr(coef_reg(7, 1), 32'h100, 1'b1, "bank of the new set");

  items_hold = 1'b0;
  wait_state(CH, RDM_APPLY_IDLE);
  wr(coef_reg(6, 2), 32'h100, 1'b0, "old bank after the marker retires");
  wr(16'(RDM_IRQ_STATUS), RDM_IRQ_ALL);
endtask

// FLUSH THAT DISABLES, WITH THE LAST WORD ON A NEW PAGE
// Every symbol of the cut burst is packed before the flush. Only the CLOSE(TRUNCATED) that the
// framer makes from the marker comes after it, and its partial word is the first of a new page.
task automatic case_flush_disable_close_page();
  localparam int unsigned CH = 5;
  int unsigned drops_before;
  int unsigned delivered_before;
  burst_c      burst;
  item_t       item;

  ready_percent    = 100;
  drops_before     = drops_on[CH];
  delivered_before = board.delivered;
  write_set(CH, 1'b1, RDM_RATE_2400, 4, 4);
  apply_and_wait(CH);

  // 15 whole words fill the first page behind the status word, and 8 symbols start word 15.
  burst       = new(CH);
  burst.cause = 3;
  item        = blank_item(CH);
  item.item   = OITEM_OPEN;
  items.push_back(item);
  for (int unsigned index = 0; index < 248; index++) begin
    item      = blank_item(CH);
    item.item = OITEM_PAY;
    item.bits = 2'($urandom());
    items.push_back(item);
    burst.symbols.push_back(item.bits);
    burst.fades.push_back(1'b0);
    burst.misses.push_back(1'b0);
  end
  wait_items_done();
  rd_expect(ch_reg(CH, RDM_CH_QUOTA), (32'd1 << 16) | 32'(quota_of(4, 16, 16)), "one page held");

  items_hold = 1'b1;
  item       = blank_item(CH);
  item.item  = OITEM_CLOSE;
  item.cause = 3;
  items.push_back(item);
  board.close(burst);
  write_set(CH, 1'b0, RDM_RATE_2400, 4, 4);
  commit_expect(CH, 1'b1, 1'b1);
  while (expect_valid[CH]) @(posedge clk);
  items_hold = 1'b0;
  wait_state(CH, RDM_APPLY_IDLE);
  wait_drained();
  board.flush_remaining();
  check(drops_on[CH] == drops_before, $sformatf(
        "channel %0d: the truncated burst was dropped (%0d drops)", CH, drops_on[CH] - drops_before
        ));
  check(board.delivered - delivered_before == 1 && board.skipped == 0, $sformatf(
        "%0d of 1 bursts delivered, %0d missing", board.delivered - delivered_before, board.skipped
        ));
endtask

// ONE OF MANY EQUAL BURSTS DROPPED
// Every burst has the same ten symbols, so the scoreboard can only place the drop by the order
// of delivery and the dropped flag. With a quota of two pages and the sink stalled, the 8-word
// output queue takes the first four bursts (two words each) and frees their pages, the next two
// hold both pages, and the seventh is dropped at its OPEN. After the drain two more bursts
// follow, and the first of them carries the flag.
task automatic send_same_burst(int unsigned ch, bit [1:0] symbols[10]);
  item_t  item;
  burst_c burst = new(ch);
  burst.cause = 0;
  item        = blank_item(ch);
  item.item   = OITEM_OPEN;
  items.push_back(item);
  for (int unsigned index = 0; index < 10; index++) begin
    item      = blank_item(ch);
    item.item = OITEM_PAY;
    item.bits = symbols[index];
    items.push_back(item);
    burst.symbols.push_back(symbols[index]);
    burst.fades.push_back(1'b0);
    burst.misses.push_back(1'b0);
  end
  item      = blank_item(ch);
  item.item = OITEM_CLOSE;
  items.push_back(item);
  board.close(burst);
endtask

task automatic case_equal_bursts_drop();
  localparam int unsigned CH = 4;
  localparam int unsigned STALLED = 7;
  localparam int unsigned DROPPED = 6;
  bit [1:0] symbols[10];

  ready_percent = 100;
  foreach (symbols[index]) begin
    symbols[index] = 2'($urandom());
  end
  write_set(CH, 1'b1, RDM_RATE_2400, 3, 1, 4, 4, 8, 2);
  apply_and_wait(CH);
  rd_expect(ch_reg(CH, RDM_CH_QUOTA), 32'(quota_of(1, 4, 4)), "QUOTA of one 4 x 4 block");

  sink_hold = 1'b1;
  for (int unsigned burst = 0; burst < STALLED; burst++) begin
    send_same_burst(CH, symbols);
    wait_items_done();
    wait_cycles(100);
  end
  check(drops_on[CH] == 1, $sformatf("%0d drops with the sink stalled, expected one", drops_on[CH]
        ));
  check(board.dropped_seq[CH].size() == 1 && board.dropped_seq[CH][0] == DROPPED, $sformatf(
        "dropped bursts %p, expected burst %0d", board.dropped_seq[CH], DROPPED));

  sink_hold = 1'b0;
  wait_drained();
  for (int unsigned burst = 0; burst < 2; burst++) begin
    send_same_burst(CH, symbols);
  end
  wait_drained();
  board.flush_remaining();
  check(board.delivered_on[CH] == STALLED + 1 && board.skipped_on[CH] == 1, $sformatf(
        "%0d bursts delivered and %0d dropped, expected %0d and one",
        board.delivered_on[CH],
        board.skipped_on[CH],
        STALLED + 1
        ));
  rd_expect(16'(RDM_DROP_COUNT), 32'd1, "DROP_COUNT");
endtask

// SEQUENCE
// With +case=NAME one case runs alone after the reset, otherwise the whole sequence runs.
initial begin
  int unsigned run_seed;
  string       case_only;
  if (!$value$plusargs("seed=%d", run_seed)) begin
    run_seed = 1;
  end
  void'($urandom(run_seed));
  do_reset(5);
  if ($value$plusargs("case=%s", case_only)) begin
    samples_on = 1'b1;
    case (case_only)
      "flush_shrinks_quota": case_flush_shrinks_quota();
      "flush_disable_close_page": case_flush_disable_close_page();
      "bank_held_until_retire": case_bank_held_until_retire();
      "equal_bursts_drop": case_equal_bursts_drop();
      default: check(1'b0, $sformatf("no case named %s", case_only));
    endcase
  end else begin
    case_first_cycle_coef();
    case_reset_values();
    case_apb_errors();
    samples_on = 1'b1;
    case_admission();
    case_bank_locks();
    case_apply_paths();
    case_report_races();
    case_live_sink(60, 60);
    case_live_sink(40, 100);
    case_stall();
    case_counters();
    case_stalled_alarms();
    case_events_every_cycle(3000);
    case_close_every_cycle(300);
    case_irq();
    case_reset_in_traffic();
  end
  check(apb_max_wait < 256, $sformatf("longest APB wait %0d cycles", apb_max_wait));
  check(loads_checked > 0, "no shadow loads checked");
  for (int unit = 0; unit < 3; unit++) begin
    check(load_queue[unit].size() == 0 && load_pending[unit].size() == 0, $sformatf(
          "shadow port %0d still holds %0d requests and %0d reads at the end",
          unit,
          load_queue[unit].size(),
          load_pending[unit].size()
          ));
    check(load_wait_max[unit] <= 32, $sformatf(
          "shadow port %0d waited %0d cycles for a grant", unit, load_wait_max[unit]));
  end
  check(board.errors == 0, $sformatf("%0d scoreboard errors", board.errors));
  $display(
      "tb_ctrl_out: %0d checks, %0d errors, %0d injections, %0d shadow loads, %0d bursts delivered",
      checks, errors, injections, loads_checked, delivered_total + board.delivered);
  if (errors == 0 && board.errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $error("TEST FAILED");
  end
  $finish;
end

// Output unit and control apply sequencer test with models of the other units.
module tb_ctrl_out;

  import rdm_pkg::*;
  import rdm_regs_pkg::*;
  import tb_ctrl_out_sb_pkg::*;

  localparam int unsigned NUM_CH = 8;
  localparam int unsigned RATE_BUDGET = 16;
  localparam int unsigned POOL_WORDS = 2048;
  localparam int unsigned POOL_PAGES = POOL_WORDS / 16;
  localparam int unsigned WATCHDOG = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // INTERFACES
  rdm_sched_if #(.NUM_CH(NUM_CH)) sched ();
  rdm_coef_if coef ();
  rdm_park_if #(.NUM_CH(NUM_CH)) park ();
  rdm_out_ctl_if #(
      .NUM_CH    (NUM_CH),
      .PAGE_CNT_W(10)
  ) outc ();
  rdm_frm_evt_if evt ();
  rdm_shadow_rd_if shadow_pwr ();
  rdm_shadow_rd_if shadow_tim ();
  rdm_shadow_rd_if shadow_frm ();
  rdm_dec_out_if dec ();

  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  logic        m_axis_tvalid;
  logic        m_axis_tready = 1'b0;
  logic [31:0] m_axis_tdata;
  logic [12:0] m_axis_tuser;
  logic        m_axis_tlast;

  // Control sees the flags driven here, and the output unit drives its own set.
  rdm_overflow_if unit_overflow ();
  rdm_overflow_if out_overflow ();

  initial begin
    unit_overflow.chan_flag = 1'b0;
    unit_overflow.pwr_flag  = 1'b0;
    unit_overflow.tim_flag  = 1'b0;
    unit_overflow.ddet_flag = 1'b0;
    unit_overflow.frm_flag  = 1'b0;
    unit_overflow.dec_flag  = 1'b0;
    unit_overflow.out_flag  = 1'b0;
  end

  // DESIGN
  rdm_ctrl #(
      .NUM_CH     (NUM_CH),
      .RATE_BUDGET(RATE_BUDGET),
      .POOL_WORDS (POOL_WORDS)
  ) u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (3'd0),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .sched     (sched),
      .coef      (coef),
      .park      (park),
      .outc      (outc),
      .evt       (evt),
      .shadow_pwr(shadow_pwr),
      .shadow_tim(shadow_tim),
      .shadow_frm(shadow_frm),
      .overflow  (unit_overflow.ctrl)
  );

  rdm_out #(
      .NUM_CH    (NUM_CH),
      .POOL_WORDS(POOL_WORDS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (dec),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .ctl          (outc),
      .overflow     (out_overflow.out)
  );

  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  // WATCHDOG
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  // SHARED TEST STATE
  int unsigned tb_count = 0;  // stamp of the next sample
  int unsigned last_command_stamp;
  int unsigned park_stamp_sent                           [NUM_CH];
  int unsigned delivered_total = 0;

  // APB DRIVER
  int unsigned apb_first_cycle;  // cycle number of the first access cycle
  int unsigned apb_done_cycle;
  int unsigned apb_done_count;  // sample count in the completion cycle
  int unsigned apb_max_wait = 0;
  bit event_in_first_cycle = 1'b0;  // pulse a fade onset and an overrun in the first access cycle
  int unsigned event_ch = 0;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit err, input logic [3:0] strobe = 4'hF);
    int unsigned wait_cycles = 0;
    @(posedge clk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strobe : 4'h0;
    @(posedge clk);
    #1;
    penable         = 1'b1;
    apb_first_cycle = cycle;
    if (event_in_first_cycle) begin
      evt.fade_onset = 1'b1;
      evt.fade_ch    = CH_W'(event_ch);
      sched.overrun  = 1'b1;
    end
    @(posedge clk);
    #1;
    if (event_in_first_cycle) begin
      evt.fade_onset       = 1'b0;
      sched.overrun        = 1'b0;
      event_in_first_cycle = 1'b0;
    end
    // PREADY is registered, so it is never high in the first access cycle.
    forever begin
      @(negedge clk);
      if (pready) begin
        break;
      end
      wait_cycles++;
    end
    apb_done_cycle = cycle;
    apb_done_count = tb_count;
    rdata          = prdata;
    err            = pslverr;
    if (wait_cycles > apb_max_wait) begin
      apb_max_wait = wait_cycles;
    end
    @(posedge clk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data, bit exp_err = 1'b0, string what = "");
    logic [31:0] rdata;
    bit          err;
    apb(1'b1, addr, data, rdata, err);
    check(err == exp_err, $sformatf(
          "write %h: PSLVERR %0d, expected %0d %s", addr, err, exp_err, what));
  endtask

  task automatic rd(logic [15:0] addr, output logic [31:0] data, input bit exp_err = 1'b0);
    bit err;
    apb(1'b0, addr, '0, data, err);
    check(err == exp_err, $sformatf("read %h: PSLVERR %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic rd_expect(logic [15:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    rd(addr, data);
    check(data === expected, $sformatf(
          "%s: read %h from %h, expected %h", what, data, addr, expected));
  endtask

  function automatic logic [15:0] ch_reg(int unsigned ch, logic [31:0] offset);
    return 16'(RDM_CH_BASE + RDM_CH_STRIDE * ch + offset);
  endfunction

  function automatic logic [15:0] coef_reg(int unsigned bank, int unsigned tap);
    return 16'(RDM_COEF_BASE + RDM_COEF_BANK_STRIDE * bank + 4 * tap);
  endfunction

  // SHADOW MIRROR AND CHANNEL SETS
  logic [31:0] mirror[NUM_CH][12];

  task automatic write_set(int unsigned ch, bit enable, int unsigned rate, int unsigned bank,
                           int unsigned max_blocks, int unsigned rows = 16, int unsigned cols = 16,
                           int unsigned post_len = 16, int unsigned post_win = 2);
    logic [31:0] words[12];
    words[0]  = 32'(enable) | (32'(rate) << RDM_SH_CTRL_RATE_SHIFT) | (32'(bank) << RDM_SH_CTRL_BANK_SHIFT);
    words[1] = 32'h0100_0000 + 32'(ch) * 32'h0011_0000;
    words[2] = 32'd5000;
    words[3] = 32'd2000;
    words[4] = 32'd2 | (32'd4 << 8) | (32'd64 << 16) | (32'd4 << 26);
    words[5] = 32'(rows) | (32'(cols) << 8) | (32'(max_blocks) << 16);
    words[6] = 32'd16 | (32'd12 << 8);
    words[7] = 32'(post_len) | (32'd12 << 8) | (32'(post_win) << 16) | (32'd40 << 20);
    words[8] = $urandom();
    words[9] = $urandom();
    words[10] = $urandom();
    words[11] = $urandom();
    for (int word = 0; word < 12; word++) begin
      wr(ch_reg(ch, 32'(4 * word)), words[word], 1'b0, "shadow set");
      mirror[ch][word] = words[word];
    end
  endtask

  function automatic int unsigned quota_of(int unsigned max_blocks, int unsigned rows,
                                           int unsigned cols);
    int unsigned words = 1 + (max_blocks * (rows * cols - 2) + 15) / 16;
    return (words + 15) / 16 + 1;
  endfunction

  // SAMPLE COUNTER AND CHANNELIZER MODEL
  int unsigned spacing = 64;
  bit          samples_on = 1'b0;
  int unsigned expect_inject     [NUM_CH];
  bit          expect_valid      [NUM_CH];
  bit          expect_flush      [NUM_CH];
  int unsigned injections = 0;
  int unsigned inject_stamp      [NUM_CH];

  initial begin
    sched.sample_valid = 1'b0;
    sched.overrun      = 1'b0;
    sched.inject_valid = 1'b0;
    sched.inject_ch    = '0;
  end

  task automatic sweep_injections(int unsigned stamp);
    logic [NUM_CH-1:0] due;
    logic [NUM_CH-1:0] flush;
    @(negedge clk);
    due   = sched.inject_due;
    flush = sched.inject_flush;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (expect_valid[ch] && expect_inject[ch] == stamp) begin
        check(due[ch], $sformatf("channel %0d: no injection due at sample %0d", ch, stamp));
      end
      if (due[ch]) begin
        check(expect_valid[ch] && expect_inject[ch] == stamp, $sformatf(
              "channel %0d: injection at sample %0d, expected %0d (valid %0d)",
              ch,
              stamp,
              expect_inject[ch],
              expect_valid[ch]
              ));
        check(flush[ch] == expect_flush[ch], $sformatf(
              "channel %0d: inject_flush %0d", ch, flush[ch]));
        @(posedge clk);
        #1;
        sched.inject_valid = 1'b1;
        sched.inject_ch    = CH_W'(ch);
        @(posedge clk);
        #1;
        sched.inject_valid = 1'b0;
        expect_valid[ch]   = 1'b0;
        inject_stamp[ch]   = stamp;
        injections++;
        marker_out(ch);
        shadow_load(ch);
      end
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (samples_on && rst_n) begin
        int unsigned stamp;
        repeat (spacing - 1) @(posedge clk);
        #1;
        sched.sample_valid = 1'b1;
        stamp              = tb_count;
        @(posedge clk);
        #1;
        sched.sample_valid = 1'b0;
        tb_count++;
        sweep_injections(stamp);
      end
    end
  end

  // FRAMER MODEL
  initial begin
    park.report_valid = 1'b0;
    park.report_ch    = '0;
    park.report_stamp = '0;
    evt.fade_onset    = 1'b0;
    evt.fade_ch       = '0;
  end

  task automatic park_report(int unsigned ch, int unsigned stamp);
    @(posedge clk);
    #1;
    park.report_valid = 1'b1;
    park.report_ch    = CH_W'(ch);
    park.report_stamp = STAMP_W'(stamp);
    @(posedge clk);
    #1;
    park.report_valid = 1'b0;
  endtask

  task automatic fade_event(int unsigned ch);
    @(posedge clk);
    #1;
    evt.fade_onset = 1'b1;
    evt.fade_ch    = CH_W'(ch);
    @(posedge clk);
    #1;
    evt.fade_onset = 1'b0;
  endtask

  // COEFFICIENT RAM MODEL
  logic signed [17:0] coef_mem[8][256];

  initial begin
    coef.ack   = 1'b0;
    coef.rdata = '0;
    forever begin
      @(posedge clk);
      if (coef.req && !coef.ack) begin
        repeat ($urandom_range(0, 6)) @(posedge clk);
        #1;
        coef.ack = 1'b1;
        if (coef.write) begin
          coef_mem[coef.bank][coef.tap] = coef.wdata;
        end else begin
          coef.rdata = coef_mem[coef.bank][coef.tap];
        end
        @(posedge clk);
        #1;
        coef.ack = 1'b0;
      end
    end
  end

  // SHADOW CLIENTS
  // Each unit loads words of the frozen set after its marker and checks them against the mirror.
  typedef struct {
    int unsigned ch;
    int unsigned word;
  } load_t;

  load_t       load_queue        [3]                                                    [$];
  load_t       load_pending      [3]                                                    [$];
  int unsigned loads_checked = 0;
  int unsigned load_wait         [3];  // cycles the oldest request of a port has waited
  int unsigned load_wait_max     [3];

  task automatic shadow_load(int unsigned ch);
    for (int word = 0; word < 12; word++) begin
      load_t load;
      load.ch   = ch;
      load.word = word;
      load_queue[word%3].push_back(load);
    end
  endtask

  for (genvar unit = 0; unit < 3; unit++) begin : g_client
    always @(negedge clk) begin
      logic        gnt;
      logic        rvalid;
      logic [31:0] rdata;
      case (unit)
        0: begin
          gnt    = shadow_pwr.gnt;
          rvalid = shadow_pwr.rvalid;
          rdata  = shadow_pwr.rdata;
        end
        1: begin
          gnt    = shadow_tim.gnt;
          rvalid = shadow_tim.rvalid;
          rdata  = shadow_tim.rdata;
        end
        default: begin
          gnt    = shadow_frm.gnt;
          rvalid = shadow_frm.rvalid;
          rdata  = shadow_frm.rdata;
        end
      endcase
      if (rvalid) begin
        load_t load;
        check(load_pending[unit].size() != 0, "shadow: read data without a request");
        if (load_pending[unit].size() != 0) begin
          load = load_pending[unit].pop_front();
          check(rdata === mirror[load.ch][load.word], $sformatf(
                "shadow port %0d: channel %0d word %0d read %h, expected %h",
                unit,
                load.ch,
                load.word,
                rdata,
                mirror[load.ch][load.word]
                ));
          loads_checked++;
        end
      end
      if (gnt) begin
        load_pending[unit].push_back(load_queue[unit].pop_front());
      end

      // Every unit port must be served while the others keep requesting.
      if (!rst_n || gnt || load_queue[unit].size() == 0) begin
        load_wait[unit] = 0;
      end else begin
        load_wait[unit]++;
        if (load_wait[unit] > load_wait_max[unit]) load_wait_max[unit] = load_wait[unit];
      end
    end

    always @(posedge clk) begin
      #1;
      case (unit)
        0: begin
          shadow_pwr.req  = (load_queue[0].size() != 0);
          shadow_pwr.ch   = CH_W'(load_queue[0].size() != 0 ? load_queue[0][0].ch : 0);
          shadow_pwr.word = 4'(load_queue[0].size() != 0 ? load_queue[0][0].word : 0);
        end
        1: begin
          shadow_tim.req  = (load_queue[1].size() != 0);
          shadow_tim.ch   = CH_W'(load_queue[1].size() != 0 ? load_queue[1][0].ch : 0);
          shadow_tim.word = 4'(load_queue[1].size() != 0 ? load_queue[1][0].word : 0);
        end
        default: begin
          shadow_frm.req  = (load_queue[2].size() != 0);
          shadow_frm.ch   = CH_W'(load_queue[2].size() != 0 ? load_queue[2][0].ch : 0);
          shadow_frm.word = 4'(load_queue[2].size() != 0 ? load_queue[2][0].word : 0);
        end
      endcase
    end
  end

  // DECODER ITEM SOURCE
  typedef struct {
    int unsigned ch;
    bit          apply;
    bit          flush;
    oitem_e      item;
    bit [1:0]    bits;
    bit          fade;
    bit          mismatch;
    int unsigned cause;
  } item_t;

  item_t       items                                             [     $];
  bit          items_hold = 1'b0;
  int unsigned item_gap = 0;  // largest random gap between items
  scoreboard_c board = new();
  burst_c      open_burst                                        [NUM_CH];

  initial begin
    dec.valid    = 1'b0;
    dec.hdr      = '0;
    dec.item     = OITEM_OPEN;
    dec.bits     = '0;
    dec.fade     = 1'b0;
    dec.mismatch = 1'b0;
    dec.cause    = END_NORMAL;
    forever begin
      item_t item;
      @(posedge clk);
      #1;
      dec.valid = 1'b0;
      if (items.size() != 0 && rst_n && dec.ready && !items_hold) begin
        item = items.pop_front();
        if (item_gap != 0) begin
          repeat ($urandom_range(0, item_gap)) @(posedge clk);
          #1;
        end
        dec.valid     = 1'b1;
        dec.hdr       = '0;
        dec.hdr.ch    = CH_W'(item.ch);
        dec.hdr.kind  = item.apply ? KIND_APPLY : KIND_DATA;
        dec.hdr.flush = item.flush;
        dec.item      = item.item;
        dec.bits      = item.bits;
        dec.fade      = item.fade;
        dec.mismatch  = item.mismatch;
        dec.cause     = end_cause_e'(item.cause);
      end
    end
  end

  function automatic item_t blank_item(int unsigned ch);
    item_t item;
    item.ch       = ch;
    item.apply    = 1'b0;
    item.flush    = 1'b0;
    item.item     = OITEM_OPEN;
    item.bits     = '0;
    item.fade     = 1'b0;
    item.mismatch = 1'b0;
    item.cause    = 0;
    return item;
  endfunction

  task automatic marker_out(int unsigned ch);
    item_t item;
    item       = blank_item(ch);
    item.apply = 1'b1;
    item.flush = expect_flush[ch];
    items.push_back(item);
  endtask

  // One whole burst of one channel in the item queue, recorded for the scoreboard.
  task automatic send_burst(int unsigned ch, int unsigned symbols, int unsigned cause);
    item_t  item;
    burst_c burst = new(ch);
    burst.cause = cause;
    item        = blank_item(ch);
    item.item   = OITEM_OPEN;
    items.push_back(item);
    for (int unsigned index = 0; index < symbols; index++) begin
      item          = blank_item(ch);
      item.item     = OITEM_PAY;
      item.bits     = 2'($urandom());
      item.fade     = ($urandom_range(0, 15) == 0);
      item.mismatch = ($urandom_range(0, 3) == 0);
      items.push_back(item);
      burst.symbols.push_back(item.bits);
      burst.fades.push_back(item.fade);
      burst.misses.push_back(item.mismatch);
    end
    item       = blank_item(ch);
    item.item  = OITEM_CLOSE;
    item.cause = cause;
    items.push_back(item);
    board.close(burst);
  endtask

  // Several channels' bursts interleaved item by item, each channel in order.
  task automatic send_interleaved(int unsigned bursts, int unsigned max_symbols,
                                  int unsigned channels);
    item_t  lanes    [NUM_CH][$];
    burst_c pending  [NUM_CH][$];
    int     left = 0;
    for (int unsigned index = 0; index < bursts; index++) begin
      int unsigned ch = $urandom_range(0, channels - 1);
      int unsigned symbols = $urandom_range(0, max_symbols);
      int unsigned cause = $urandom_range(0, 3);
      item_t       item;
      burst_c      burst = new(ch);
      burst.cause = cause;
      item        = blank_item(ch);
      item.item   = OITEM_OPEN;
      lanes[ch].push_back(item);
      for (int unsigned symbol = 0; symbol < symbols; symbol++) begin
        item          = blank_item(ch);
        item.item     = OITEM_PAY;
        item.bits     = 2'($urandom());
        item.fade     = ($urandom_range(0, 15) == 0);
        item.mismatch = ($urandom_range(0, 3) == 0);
        lanes[ch].push_back(item);
        burst.symbols.push_back(item.bits);
        burst.fades.push_back(item.fade);
        burst.misses.push_back(item.mismatch);
      end
      item       = blank_item(ch);
      item.item  = OITEM_CLOSE;
      item.cause = cause;
      lanes[ch].push_back(item);
      pending[ch].push_back(burst);
      left += symbols + 2;
    end
    while (left > 0) begin
      int unsigned ch = $urandom_range(0, channels - 1);
      if (lanes[ch].size() != 0) begin
        item_t item = lanes[ch].pop_front();
        items.push_back(item);
        if (item.item == OITEM_CLOSE) begin
          board.close(pending[ch].pop_front());
        end
        left--;
      end
    end
  endtask

  // OUTPUT MONITOR AND SINK
  int unsigned        ready_percent = 100;
  bit                 sink_hold = 1'b0;
  bit          [31:0] out_words           [     $];
  bit          [12:0] out_users           [     $];
  int unsigned        drops_seen = 0;
  int unsigned        drops_on            [NUM_CH];
  int unsigned        retires = 0;

  always @(posedge clk) begin
    #1;
    m_axis_tready = !sink_hold && ($urandom_range(1, 100) <= ready_percent);
  end

  always @(negedge clk) begin
    if (rst_n && outc.drop_valid) begin
      drops_seen++;
      drops_on[outc.drop_ch]++;
      board.drop_event(outc.drop_ch);
    end
    if (rst_n && outc.close_valid) begin
      board.close_event(outc.close_ch);
    end
    if (rst_n && outc.retire_valid) begin
      retires++;
    end
    if (rst_n && m_axis_tvalid && m_axis_tready) begin
      out_words.push_back(m_axis_tdata);
      out_users.push_back(m_axis_tuser);
      if (m_axis_tlast) begin
        board.deliver(out_words, out_users);
        out_words.delete();
        out_users.delete();
      end
    end
  end

  // CLOSE EVENTS
  // Each close event is logged with its cycle as control sees it, and the longest run of
  // consecutive cycles with one is kept, to show that events came in every cycle.
  int unsigned close_log_cycle   [$];
  int unsigned close_log_ch      [$];
  bit          close_log_alarm   [$];
  int unsigned close_run = 0;
  int unsigned close_run_max = 0;

  always @(negedge clk) begin
    if (rst_n && outc.close_valid) begin
      close_log_cycle.push_back(cycle);
      close_log_ch.push_back(outc.close_ch);
      close_log_alarm.push_back(outc.close_cause inside {END_NO_POSTAMBLE, END_LOST});
      close_run++;
      if (close_run > close_run_max) begin
        close_run_max = close_run;
      end
    end else begin
      close_run = 0;
    end
  end

  // HELPERS
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_items_done();
    while (items.size() != 0) @(posedge clk);
    wait_cycles(20);
  endtask

  // The output must stay idle for 64 cycles running, because a burst whose last item has just
  // left the queue reaches the drain a few cycles later.
  task automatic wait_drained();
    int unsigned limit = 0;
    int unsigned quiet = 0;
    while (quiet < 64 && limit < 200000) begin
      @(posedge clk);
      limit++;
      if (items.size() != 0 || dec.valid || m_axis_tvalid || u_out.u_drain.active || u_out.burst_valid) begin
        quiet = 0;
      end else begin
        quiet++;
      end
    end
  endtask

  task automatic wait_state(int unsigned ch, int unsigned state, int unsigned limit = 200000);
    logic [31:0] data;
    int unsigned count = 0;
    do begin
      rd(ch_reg(ch, RDM_CH_STATE), data);
      count++;
    end while ((data & RDM_CH_STATE_APPLY_MASK) != state && count < limit / 10);
    check((data & RDM_CH_STATE_APPLY_MASK) == state, $sformatf(
          "channel %0d: apply state %0d, expected %0d", ch, data & 3, state));
  endtask

  // The command's stamp is the sample count in its completion cycle.
  task automatic command(int unsigned ch, bit flush, bit exp_err, string what = "");
    logic        [31:0] data;
    bit                 err;
    int unsigned        stamp;
    apb(1'b1, 16'(RDM_COMMAND), 32'(ch) | (flush ? RDM_COMMAND_FLUSH : RDM_COMMAND_COMMIT), data,
        err);
    stamp = apb_done_count;
    check(err == exp_err, $sformatf(
          "command %s channel %0d: PSLVERR %0d, expected %0d", what, ch, err, exp_err));
    last_command_stamp = stamp;
  endtask

  task automatic commit_expect(int unsigned ch, bit flush, bit enabled_now);
    command(ch, flush, 1'b0);
    if (flush || !enabled_now) begin
      expect_inject[ch] = last_command_stamp;
      expect_valid[ch]  = 1'b1;
      expect_flush[ch]  = flush;
    end
    rd_expect(ch_reg(ch, RDM_CH_COMMIT_STAMP), last_command_stamp, "COMMIT_STAMP");
  endtask

  task automatic apply_and_wait(int unsigned ch);
    commit_expect(ch, 1'b0, 1'b0);
    wait_state(ch, RDM_APPLY_IDLE);
  endtask

  `include "tb_ctrl_out_cases.svh"

endmodule

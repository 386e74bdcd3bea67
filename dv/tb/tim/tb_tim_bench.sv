// One timing recovery build driven against the behavioural reference.
module tb_tim_bench #(
    parameter int unsigned NUM_CH      = 48,
    parameter int unsigned SEED_OFFSET = 0
) (
    output bit done,
    output int errors,
    output int feedback_stalls,
    output int tight_feedback,
    output int symbols_checked,
    output int markers_checked,
    output int flush_markers,
    output int vector_symbols
);
  import rdm_pkg::*;
  import tb_tim_pkg::*;

  localparam int MAX_CYCLES = 3_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  rdm_pwr_tim_if in_if ();
  rdm_tim_ddet_if out_if ();
  rdm_burst_fb_if #(.NUM_CH(NUM_CH)) fb_if ();
  rdm_shadow_rd_if shadow_if ();
  logic overflow;
  rdm_overflow_if overflow_flags ();

  assign overflow = overflow_flags.tim_flag;

  rdm_tim #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_if),
      .out     (out_if),
      .fb      (fb_if),
      .shadow  (shadow_if),
      .overflow(overflow_flags.tim)
  );

  // TESTBENCH STATE
  tb_rng            rng_drive;
  tb_rng            rng_ready;
  tb_rng            rng_framer;
  tb_rng            rng_shadow;
  tb_tim_ref        refs       [NUM_CH];
  tb_signal         signals    [NUM_CH];
  tb_plan           plans      [NUM_CH] [$];
  logic      [31:0] timing_word[NUM_CH];
  tb_sym_t          expected   [     $];

  bit         applied    [NUM_CH];  // a marker was sent since the last reset
  bit         retired    [NUM_CH];  // the framer model took the last marker
  int         sent_seq   [NUM_CH];
  int         out_seq    [NUM_CH];
  int         out_count  [NUM_CH];
  int         frame_seq  [NUM_CH];
  int         frame_count[NUM_CH];
  bit         frame_epoch[NUM_CH];
  logic [7:0] frame_hist [NUM_CH];

  int          cycle;
  bit          abort_traffic;
  int          slow_framer;
  int          ready_percent;
  logic [15:0] stamp;

  // Testbench signals change at the falling edge, so every handshake is settled at the rising one.

  // OUTPUT READY
  int stall_left;

  function automatic void drive_ready();
    if (stall_left > 0) begin
      stall_left--;
      out_if.ready = 1'b0;
    end else if (rng_ready.chance(1)) begin
      stall_left   = rng_ready.range(20, 300);
      out_if.ready = 1'b0;
    end else begin
      out_if.ready = rng_ready.chance(ready_percent);
    end
  endfunction

  // SHADOW STORE MODEL
  typedef enum {
    SHADOW_IDLE,
    SHADOW_GRANT,
    SHADOW_TAKEN,
    SHADOW_DATA
  } shadow_state_e;

  shadow_state_e            shadow_state;
  int                       shadow_wait;
  logic          [CH_W-1:0] shadow_ch;

  always @(negedge clk) begin
    shadow_if.rvalid = 1'b0;
    if (!rst_n) begin
      shadow_if.gnt = 1'b0;
      shadow_state  = SHADOW_IDLE;
    end else begin
      unique case (shadow_state)
        SHADOW_IDLE: begin
          if (shadow_if.req) begin
            shadow_wait  = rng_shadow.range(0, 3);
            shadow_state = SHADOW_GRANT;
          end
        end
        SHADOW_GRANT: begin
          if (!shadow_if.req) begin
            $error("shadow request withdrawn before its grant");
            errors++;
          end
          if (shadow_wait == 0) begin
            if (shadow_if.word != 4'(SH_TIMING)) begin
              $error("shadow request for word %0d", shadow_if.word);
              errors++;
            end
            shadow_if.gnt = 1'b1;
            shadow_ch     = shadow_if.ch;
            shadow_state  = SHADOW_TAKEN;
          end else begin
            shadow_wait--;
          end
        end
        SHADOW_TAKEN: begin
          shadow_if.gnt = 1'b0;
          shadow_wait   = rng_shadow.range(0, 4);
          shadow_state  = SHADOW_DATA;
        end
        default: begin
          if (shadow_wait == 0) begin
            // Unnamed bits carry noise, which the unit must ignore.
            shadow_if.rvalid = 1'b1;
            shadow_if.rdata  = timing_word[shadow_ch] | (32'(rng_shadow.range(0, 31)) << 3);
            shadow_state     = SHADOW_IDLE;
          end else begin
            shadow_wait--;
          end
        end
      endcase
    end
  end

  // SCOREBOARD AND FRAMER MODEL
  typedef struct {
    item_hdr_t hdr;
    int        due;
  } tb_pending_t;

  tb_pending_t pending  [$];
  int          last_due;

  function automatic void check_output();
    tb_sym_t got;
    tb_sym_t want;
    int      ch;

    got.hdr     = out_if.hdr;
    got.xm_i    = longint'(out_if.xm_i);
    got.xm_q    = longint'(out_if.xm_q);
    got.xp_i    = longint'(out_if.xp_i);
    got.xp_q    = longint'(out_if.xp_q);
    got.present = out_if.present;
    got.level   = int'(out_if.level);
    got.track   = out_if.track;
    ch          = int'(got.hdr.ch);

    if (expected.size() == 0) begin
      $error("unexpected output: channel %0d kind %0d stamp %0d", ch, got.hdr.kind, got.hdr.stamp);
      errors++;
      return;
    end
    want = expected.pop_front();

    if (got.hdr != want.hdr || got.xm_i != want.xm_i || got.xm_q != want.xm_q ||
        got.xp_i != want.xp_i || got.xp_q != want.xp_q || got.present != want.present ||
        got.level != want.level || got.track != want.track) begin
      $error(
          "channel %0d stamp %0d: got hdr %h x- (%0d, %0d) x+ (%0d, %0d) p%0d l%0d t%0d, want hdr %h x- (%0d, %0d) x+ (%0d, %0d) p%0d l%0d t%0d",
          ch, got.hdr.stamp, got.hdr, got.xm_i, got.xm_q, got.xp_i, got.xp_q, got.present,
          got.level, got.track, want.hdr, want.xm_i, want.xm_q, want.xp_i, want.xp_q, want.present,
          want.level, want.track);
      errors++;
    end

    if (got.hdr.kind == KIND_APPLY) begin
      markers_checked++;
      if (got.hdr.flush) flush_markers++;
      out_seq[ch]++;
      out_count[ch] = 0;
    end else begin
      symbols_checked++;
      if (out_count[ch] >= F_DELAY) begin
        if (frame_seq[ch] != out_seq[ch] || frame_count[ch] < out_count[ch] - (F_DELAY - 1)) begin
          $error(
              "channel %0d symbol %0d left with the framer at symbol count %0d, configuration %0d of %0d",
              ch, out_count[ch], frame_count[ch], frame_seq[ch], out_seq[ch]);
          errors++;
        end else if (frame_count[ch] == out_count[ch] - (F_DELAY - 1)) begin
          tight_feedback++;
        end
      end
      out_count[ch]++;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
  end

  always @(negedge clk) begin
    int due;
    drive_ready();
    if (u_dut.fb_wait) feedback_stalls++;
    if (!rst_n) begin
      pending.delete();
      last_due = 0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        frame_seq[ch]      = 0;
        frame_count[ch]    = 0;
        frame_epoch[ch]    = 1'b0;
        frame_hist[ch]     = '0;
        out_seq[ch]        = 0;
        out_count[ch]      = 0;
        fb_if.epoch[ch]    = 1'b0;
        fb_if.consumed[ch] = '0;
        fb_if.history[ch]  = '0;
      end
    end else begin
      if (overflow) begin
        $error("overflow raised");
        errors++;
      end

      // The framer takes at most one symbol a cycle, in order, and never one still on the link.
      if (pending.size() != 0 && pending[0].due <= cycle) begin
        tb_pending_t item;
        int          ch;
        item = pending.pop_front();
        ch   = int'(item.hdr.ch);
        if (item.hdr.kind == KIND_APPLY) begin
          frame_seq[ch]++;
          frame_count[ch] = 0;
          frame_epoch[ch] = !frame_epoch[ch];
          frame_hist[ch]  = '0;
          retired[ch]     = 1'b1;
        end else begin
          frame_hist[ch] = {frame_hist[ch][6:0], plans[ch][frame_seq[ch]-1].at(frame_count[ch])};
          frame_count[ch]++;
        end
        fb_if.epoch[ch]    = frame_epoch[ch];
        fb_if.consumed[ch] = 8'(frame_count[ch]);
        fb_if.history[ch]  = frame_hist[ch];
      end

      // valid and ready are settled here, so the item leaves at the next rising edge
      if (out_if.valid && out_if.ready) begin
        check_output();
        due = cycle + rng_framer.range(0, slow_framer);
        if (due < last_due) due = last_due;
        last_due = due;
        pending.push_back('{hdr: out_if.hdr, due: due});
      end
    end
  end

  // DRIVER
  task automatic send_item(item_hdr_t hdr, int sample_i, int sample_q, bit present, int level,
                           output bit taken);
    if (clk) @(negedge clk);
    in_if.valid   = 1'b1;
    in_if.hdr     = hdr;
    in_if.i       = 16'(sample_i);
    in_if.q       = 16'(sample_q);
    in_if.present = present;
    in_if.level   = 5'(level);
    taken         = 1'b0;
    while (!taken && !abort_traffic) begin
      #1;
      taken = in_if.ready && rst_n;
      @(negedge clk);
    end

    // An item cut off by the reset test stays valid until reset is asserted.
    if (taken) in_if.valid = 1'b0;
  endtask

  function automatic logic [31:0] random_timing();
    int acq;
    int n_track;
    int n_max;
    int fade_step;
    acq = rng_drive.range(1, 4);
    n_track = rng_drive.chance(80) ? rng_drive.range(1, 8) : rng_drive.range(1, 255);
    n_max = rng_drive.chance(70) ? n_track * (1 << rng_drive.range(0, 5)) :
        rng_drive.range(n_track, 1023);
    if (n_max > 1023) n_max = 1023;
    fade_step = rng_drive.chance(80) ? rng_drive.range(1, 6) : rng_drive.range(1, 63);
    return {6'(fade_step), 10'(n_max), 8'(n_track), 5'd0, 3'(acq)};
  endfunction

  task automatic send_marker(int ch);
    item_hdr_t hdr;
    tb_plan    plan;
    bit        taken;
    timing_word[ch] = random_timing();
    plan            = new(rng_drive, 4000);
    hdr.ch          = CH_W'(ch);
    hdr.kind        = KIND_APPLY;
    hdr.flush       = rng_drive.chance(50);
    hdr.stamp       = stamp;
    send_item(hdr, rng_drive.range(-32768, 32767), rng_drive.range(-32768, 32767), rng_drive.chance(
              50), rng_drive.range(0, 31), taken);
    if (taken) begin
      tb_sym_t sym;
      plans[ch].push_back(plan);
      sent_seq[ch]++;
      applied[ch] = 1'b1;
      retired[ch] = 1'b0;
      refs[ch].restart(timing_word[ch], plan);
      sym = '{hdr: hdr, default: 0};
      expected.push_back(sym);
      stamp += 16'(rng_drive.range(1, 3));
    end
  endtask

  task automatic send_data(int ch);
    item_hdr_t hdr;
    int        sample_i;
    int        sample_q;
    bit        present;
    int        level;
    bit        taken;
    tb_sym_t   sym;
    signals[ch].next(sample_i, sample_q, present);
    level     = rng_drive.range(0, 31);
    hdr.ch    = CH_W'(ch);
    hdr.kind  = KIND_DATA;
    hdr.flush = 1'b0;
    hdr.stamp = stamp;
    send_item(hdr, sample_i, sample_q, present, level, taken);
    if (taken) begin
      if (refs[ch].step(sample_i, sample_q, present, level, hdr, sym)) begin
        expected.push_back(sym);
      end
      stamp += 16'(rng_drive.range(1, 3));
    end
  endtask

  task automatic run_traffic(int items, int channel_count, int gap_percent, int restart_per_mille);
    int chans[$];
    int ch;
    int run;
    chans.push_back(0);
    if (channel_count > 1) chans.push_back(NUM_CH - 1);
    while (chans.size() < channel_count) begin
      int pick;
      pick = rng_drive.range(0, NUM_CH - 1);
      if (!(pick inside {chans})) chans.push_back(pick);
    end
    foreach (chans[index]) begin
      if (signals[chans[index]] == null) begin
        int kind;
        kind = rng_drive.range(0, 9);
        signals[chans[index]] = new(rng_drive, (kind < 8) ? 0 : kind - 7);
      end
    end

    run = 0;
    ch  = chans[0];
    for (int count = 0; count < items && !abort_traffic; count++) begin
      if (run == 0) begin
        ch  = chans[rng_drive.range(0, chans.size()-1)];
        run = rng_drive.chance(30) ? rng_drive.range(4, 40) : rng_drive.range(1, 3);
      end
      run--;
      if (!applied[ch] || (retired[ch] && rng_drive.range(0, 999) < restart_per_mille)) begin
        send_marker(ch);
      end else begin
        send_data(ch);
      end
      if (rng_drive.chance(gap_percent)) begin
        repeat (rng_drive.range(1, 12)) @(negedge clk);
      end
    end
  endtask

  task automatic drain(string phase);
    int waited;
    waited = 0;
    while (expected.size() != 0 || pending.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > 200_000) begin
        $error("%s: %0d outputs never arrived", phase, expected.size());
        errors++;
        return;
      end
    end
    $display("NUM_CH %0d %s: done at cycle %0d, %0d symbols and %0d markers checked", NUM_CH,
             phase, cycle, symbols_checked, markers_checked);
  endtask

  task automatic clear_channels();
    expected.delete();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      plans[ch].delete();
      applied[ch]  = 1'b0;
      retired[ch]  = 1'b0;
      sent_seq[ch] = 0;
    end
  endtask

  // MODEL VECTORS
  // Items and expected symbols from the bit-exact model replace the reference here.
  task automatic run_vectors(string path);
    int        fd;
    string     line;
    int        ch;
    int        flush;
    int        item_stamp;
    longint    word;
    int        sample_i;
    int        sample_q;
    int        present;
    int        level;
    int        track;
    bit        taken;
    bit        marker_due;
    item_hdr_t marker_hdr;
    tb_plan    plan;
    tb_sym_t   sym;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open model vectors %s", path);
      errors++;
      return;
    end
    marker_due = 1'b0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (line[0] == "B") begin
        void'($sscanf(line, "B %d", present));
        plan.state.push_back(present[0]);
        continue;
      end

      // a marker leaves once its burst states are read
      if (marker_due) begin
        ch = int'(marker_hdr.ch);
        send_item(marker_hdr, 0, 0, 1'b0, 0, taken);
        plans[ch].push_back(plan);
        sent_seq[ch]++;
        applied[ch] = 1'b1;
        retired[ch] = 1'b0;
        sym         = '{hdr: marker_hdr, default: 0};
        expected.push_back(sym);
        marker_due = 1'b0;
      end

      if (line[0] == "A") begin
        void'($sscanf(line, "A %d %d %d %d", ch, flush, item_stamp, word));
        timing_word[ch]  = 32'(word);
        plan             = new(rng_drive, 0);
        marker_hdr.ch    = CH_W'(ch);
        marker_hdr.kind  = KIND_APPLY;
        marker_hdr.flush = flush[0];
        marker_hdr.stamp = 16'(item_stamp);
        marker_due       = 1'b1;
      end else if (line[0] == "D") begin
        item_hdr_t hdr;
        void'($sscanf(
            line, "D %d %d %d %d %d %d", ch, item_stamp, sample_i, sample_q, present, level
        ));
        hdr.ch    = CH_W'(ch);
        hdr.kind  = KIND_DATA;
        hdr.flush = 1'b0;
        hdr.stamp = 16'(item_stamp);
        send_item(hdr, sample_i, sample_q, present[0], level, taken);
      end else if (line[0] == "Y") begin
        void'($sscanf(
            line,
            "Y %d %d %d %d %d %d %d %d %d",
            ch,
            item_stamp,
            sym.xm_i,
            sym.xm_q,
            sym.xp_i,
            sym.xp_q,
            present,
            level,
            track
        ));
        sym.hdr.ch    = CH_W'(ch);
        sym.hdr.kind  = KIND_DATA;
        sym.hdr.flush = 1'b0;
        sym.hdr.stamp = 16'(item_stamp);
        sym.present   = present[0];
        sym.level     = level;
        sym.track     = track[0];
        expected.push_back(sym);
        vector_symbols++;
      end
    end
    $fclose(fd);
  endtask

  // WATCHDOG
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "TEST FAILED: NUM_CH %0d watchdog after %0d cycles", NUM_CH, MAX_CYCLES);
  end

  // PHASES
  initial begin
    int    seed;
    int    first_ch;
    string vector_path;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed += SEED_OFFSET;
    $display("NUM_CH %0d: seed %0d", NUM_CH, seed);
    done = 1'b0;
    feedback_stalls = 0;
    tight_feedback = 0;
    symbols_checked = 0;
    markers_checked = 0;
    flush_markers = 0;
    vector_symbols = 0;
    rng_drive = new(64'(seed));
    rng_ready = new(64'(seed) + 64'd1000);
    rng_framer = new(64'(seed) + 64'd2000);
    rng_shadow = new(64'(seed) + 64'd3000);
    for (int ch = 0; ch < NUM_CH; ch++) refs[ch] = new();

    in_if.valid      = 1'b0;
    in_if.hdr        = '0;
    in_if.i          = '0;
    in_if.q          = '0;
    in_if.present    = 1'b0;
    in_if.level      = '0;
    out_if.ready     = 1'b0;
    shadow_if.gnt    = 1'b0;
    shadow_if.rvalid = 1'b0;
    shadow_if.rdata  = '0;
    stall_left       = 0;
    stamp            = '0;
    errors           = 0;
    cycle            = 0;
    slow_framer      = 20;
    ready_percent    = 90;
    abort_traffic    = 1'b0;
    clear_channels();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // one channel, steady framer
    run_traffic(3000, 1, 20, 0);
    drain("single channel");

    // many channels, slow framer, back-to-back runs and restarts
    slow_framer   = 400;
    ready_percent = 60;
    run_traffic(12000, (NUM_CH < 12) ? NUM_CH : 12, 30, 4);
    drain("interleaved channels");

    // reset in mid-traffic, with items in the pipeline and in the output queue
    fork
      run_traffic(100000, (NUM_CH < 6) ? NUM_CH : 6, 10, 2);
      begin
        repeat (20000) @(negedge clk);
        while (u_dut.stage_valid == '0 || !out_if.valid) @(negedge clk);
        $display("NUM_CH %0d reset test: reset with pipeline %b at cycle %0d", NUM_CH,
                 u_dut.stage_valid, cycle);
        rst_n         = 1'b0;
        abort_traffic = 1'b1;
      end
    join
    in_if.valid = 1'b0;
    repeat (4) @(negedge clk);
    clear_channels();
    abort_traffic = 1'b0;

    // A marker waits at the input in the first cycle after reset.
    first_ch = rng_drive.range(0, NUM_CH - 1);
    rst_n    = 1'b1;
    send_marker(first_ch);
    $display("NUM_CH %0d reset test: first marker taken at cycle %0d", NUM_CH, cycle);
    run_traffic(2000, 1, 0, 0);
    drain("after reset");

    // every channel
    slow_framer   = 100;
    ready_percent = 75;
    run_traffic(12000, NUM_CH, 15, 3);
    drain("all channels");

    // restarts as soon as the framer retires a marker, with the framer far behind
    slow_framer   = 400;
    ready_percent = 80;
    run_traffic(6000, 3, 5, 400);
    drain("rapid restarts");

    // bit-exact model vectors, in the large build only
    if (NUM_CH == 48 && $value$plusargs("vectors=%s", vector_path)) begin
      slow_framer   = 50;
      ready_percent = 70;
      run_vectors(vector_path);
      drain("model vectors");
    end

    done = 1'b1;
  end

endmodule


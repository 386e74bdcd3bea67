// Burst framer testbench with a behavioural reference, shadow server, park control and decoder models.
module tb_frm;
  import rdm_pkg::*;
  import tb_frm_pkg::*;

  parameter int NUM_CH = 8;
  parameter int CYCLE_LIMIT = 200_000 * NUM_CH;

  localparam int AMPLITUDE = 30;  // nominal soft magnitude

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // DUT
  rdm_ddet_frm_if in ();
  rdm_frm_dec_if out ();
  rdm_dil_rd_if dil ();
  rdm_burst_fb_if #(.NUM_CH(NUM_CH)) fb ();
  rdm_park_if #(.NUM_CH(NUM_CH)) park ();
  rdm_frm_evt_if evt ();
  rdm_shadow_rd_if shadow ();
  logic overflow;
  rdm_overflow_if overflow_flags ();

  assign overflow = overflow_flags.frm_flag;

  rdm_frm #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in),
      .out     (out),
      .dil     (dil),
      .fb      (fb),
      .park    (park),
      .evt     (evt),
      .shadow  (shadow),
      .overflow(overflow_flags.frm)
  );

  // TEST STATE
  rng_t        rng;
  frm_ref      refs                                                    [NUM_CH];
  int          errors;
  int          checks;
  int unsigned cycle;
  bit          vector_mode;  // channel 0 also follows the model's jobs

  function automatic void fail(string message);
    errors++;
    $error("%0t: %s", $time, message);
  endfunction

  // ACTIONS
  typedef enum int {
    ACT_SYM,
    ACT_COMMIT,
    ACT_FLUSH
  } act_e;

  class action;
    act_e   kind;
    int     si;
    int     sq;
    bit     present;
    int     offset;  // COMMIT: n_c after the next symbol's stamp
    bit     refusable;  // COMMIT: dropped outside IDLE, as control refuses it
    int     ahead;  // COMMIT: n_c is the stamp of this many symbols later, when not negative
    int     step;  // SYM: stamp distance to the next symbol
    frm_set set;
  endclass

  action acts[NUM_CH][$];

  function automatic void add_sym(int ch, int si, int sq, bit present);
    action act = new();
    act.kind    = ACT_SYM;
    act.si      = si;
    act.sq      = sq;
    act.present = present;
    act.step    = rng.range(16, 64);
    acts[ch].push_back(act);
  endfunction

  function automatic void add_control(int ch, act_e kind, frm_set set, int offset = 0,
                                      bit refusable = 1'b0, int ahead = -1);
    action act = new();
    act.kind      = kind;
    act.ahead     = ahead;
    act.set       = set.copy();
    act.offset    = offset;
    act.refusable = refusable;
    acts[ch].push_back(act);
  endfunction

  // STIMULUS SHAPES
  function automatic int clamp(int value);
    return value > 63 ? 63 : value < -63 ? -63 : value;
  endfunction

  function automatic int cos8(int m);
    case (m % 8)
      0: return AMPLITUDE;
      1, 7: return AMPLITUDE * 707 / 1000;
      2, 6: return 0;
      3, 5: return -AMPLITUDE * 707 / 1000;
      default: return -AMPLITUDE;
    endcase
  endfunction

  function automatic void add_point(int ch, int m, int noise, bit present = 1'b1);
    add_sym(ch, clamp(cos8(m) + rng.range(-noise, noise)), clamp(
            cos8(m + 6) + rng.range(-noise, noise)), present);
  endfunction

  function automatic void add_noise(int ch, int count, bit present = 1'b0, int level = 8);
    for (int n = 0; n < count; n++) begin
      add_sym(ch, rng.range(-level, level), rng.range(-level, level), present);
    end
  endfunction

  // A burst: prefix, sync word, payload, postamble. Payload uses odd points only, which never reach
  // a threshold of 10/16 against an even-point pattern.
  function automatic void add_burst(int ch, frm_set set, int payload, bit with_post, int noise = 0,
                                    int fade_at = -1, int fade_len = 0, bit random_payload = 1'b0);
    for (int n = 0; n < 32; n++) add_point(ch, 4, noise);
    for (int n = 0; n < set.sync_len; n++) add_point(ch, 2 * set.sync[n], noise);
    for (int n = 0; n < payload; n++) begin
      bit faded = n >= fade_at && n < fade_at + fade_len;
      if (faded) begin
        add_sym(ch, rng.range(-3, 3), rng.range(-3, 3), 1'b0);
      end else begin
        add_point(ch, random_payload ? rng.range(0, 7) : 2 * rng.range(0, 3) + 1, noise);
      end
    end
    if (with_post) begin
      for (int n = 0; n < set.post_len; n++) add_point(ch, 2 * set.post[n], noise);
    end
  endfunction

  // Sync words whose shifted copies, preceded by the prefix, stay 3/16 below the threshold, so the
  // clean bursts are found exactly at the end of their sync word.
  function automatic bit sync_clear(frm_set set);
    for (int shift = 1; shift < set.sync_len; shift++) begin
      int c = 0;
      for (int i = 0; i < set.sync_len; i++) begin
        int q = (i < shift) ? 2 : set.sync[i-shift];
        if (q == set.sync[i]) c++;
        else if (q == (set.sync[i] + 2) % 4) c--;
      end
      if (16 * c >= (set.sync_thr - 3) * set.sync_len) return 1'b0;
    end
    // the prefix alone, right after a restart or after quiet noise
    for (int length = 1; length <= set.sync_len; length++) begin
      int c = 0;
      for (int i = set.sync_len - length; i < set.sync_len; i++) begin
        if (set.sync[i] == 2) c++;
        else if (set.sync[i] == 0) c--;
      end
      if (16 * c >= (set.sync_thr - 3) * length) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Postambles whose copies shifted by up to five symbols behind odd payload points stay 3/16 below
  // the threshold, so a postamble placed after the window is never found in it. Scaled by 1000.
  function automatic bit post_clear(frm_set set);
    for (int shift = 1; shift <= 5; shift++) begin
      int c = 707 * shift;
      int a = 1414 * shift;
      for (int i = shift; i < set.post_len; i++) begin
        int q = set.post[i-shift];
        a += 1000;
        if (q == set.post[i]) c += 1000;
        else if (q == (set.post[i] + 2) % 4) c -= 1000;
      end
      if (16 * c >= (set.post_thr - 3) * a) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void clear_patterns(frm_set set);
    int tries = 0;
    do begin
      set.random_patterns(rng);
      tries++;
    end while (!(sync_clear(
        set
    ) && post_clear(
        set
    )) && tries < 10000);
    if (tries == 10000) fail("no clear sync word found");
  endfunction

  function automatic frm_set random_set(bit smallest = 1'b0);
    frm_set set = new();
    set.post_len   = rng.range(8, 32);
    set.post_win   = rng.range(0, 4);
    set.sync_len   = rng.range(8, 32);
    set.sync_thr   = rng.range(9, 12);
    set.post_thr   = rng.range(9, 12);
    set.max_blocks = rng.range(1, 4);
    set.fade_limit = rng.range(4, 40);
    do begin
      set.rows = rng.range(1, 16);
      set.cols = rng.range(1, 16);
    end while (set.rows * set.cols < 16 || set.rows * set.cols < set.post_len + set.post_win ||
               (!smallest && set.rows * set.cols > 96));
    clear_patterns(set);
    return set;
  endfunction

  // SHADOW SERVER
  logic [31:0] shadow_words  [NUM_CH] [16];
  int          shadow_due    [     $];
  logic [31:0] shadow_data   [     $];
  int          grant_percent;

  always @(posedge clk) begin
    if (!rst_n) begin
      shadow.gnt    <= 1'b0;
      shadow.rvalid <= 1'b0;
      shadow_due.delete();
      shadow_data.delete();
    end else begin
      if (shadow.req && shadow.gnt) begin
        shadow_due.push_back(int'(cycle) + rng.range(1, 4));
        shadow_data.push_back(shadow_words[shadow.ch][shadow.word]);
      end
      shadow.gnt    <= rng.chance(grant_percent);
      shadow.rvalid <= 1'b0;
      if (shadow_due.size() != 0 && shadow_due[0] <= int'(cycle)) begin
        void'(shadow_due.pop_front());
        shadow.rvalid <= 1'b1;
        shadow.rdata  <= shadow_data.pop_front();
      end
    end
  end

  // APPLY CONTROL
  typedef enum int {
    CTL_IDLE,
    CTL_WAIT_IDLE,
    CTL_WAIT_INJECT,
    CTL_IN_FLIGHT
  } ctl_e;

  ctl_e   ctl_state  [NUM_CH];
  int     countdown  [NUM_CH];
  frm_set pending    [NUM_CH];
  bit     drop_early [NUM_CH];
  int     next_stamp [NUM_CH];
  int     outstanding[NUM_CH] [2];
  int     reports;

  // Control's request lines, changed by several processes and driven from one
  bit          req_want  [NUM_CH];
  logic [15:0] stamp_want[NUM_CH];

  always @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      park.req[ch]          <= req_want[ch];
      park.commit_stamp[ch] <= stamp_want[ch];
    end
  end

  function automatic void drop_request(int ch);
    req_want[ch] = 1'b0;
  endfunction

  function automatic void load_shadow(int ch, frm_set set);
    for (int word = 0; word < 16; word++) shadow_words[ch][word] = set.word(word);
  endfunction

  // DRIVER
  bit    drive_valid;
  int    drive_ch;
  bit    drive_apply;
  bit    drive_flush;
  int    drive_stamp;
  action drive_act;
  int    drive_si;
  int    drive_sq;
  bit    drive_present;
  int    last_ch;
  int    same_percent;
  int    idle_percent;
  int    driven;
  int    refused;

  // The marker of a parked channel goes before any control action, and at once when nothing else waits.
  function automatic bit inject_due(int ch);
    return ctl_state[ch] == CTL_WAIT_INJECT &&
           (countdown[ch] == 0 || acts[ch].size() == 0 || acts[ch][0].kind != ACT_SYM);
  endfunction

  function automatic bit gated(int ch);
    if (inject_due(ch)) return 1'b0;
    if (acts[ch].size() == 0) return 1'b1;
    case (acts[ch][0].kind)
      ACT_COMMIT: return ctl_state[ch] != CTL_IDLE && !acts[ch][0].refusable;
      ACT_FLUSH: return ctl_state[ch] != CTL_IDLE && ctl_state[ch] != CTL_WAIT_IDLE;
      default: return refs[ch].payload && outstanding[ch][refs[ch].half] != 0;
    endcase
  endfunction

  function automatic int pick_channel();
    int start;
    if (last_ch >= 0 && rng.chance(same_percent) && !gated(last_ch)) return last_ch;
    start = rng.range(0, NUM_CH - 1);
    for (int n = 0; n < NUM_CH; n++) begin
      int ch = (start + n) % NUM_CH;
      if (!gated(ch)) return ch;
    end
    return -1;
  endfunction

  // Takes control actions at the head of the channel's queue and leaves a symbol or marker to drive.
  function automatic bit prepare(int ch);
    drive_ch      = ch;
    drive_apply   = 1'b0;
    drive_flush   = 1'b0;
    drive_si      = int'(rng.next() % 128) - 64;
    drive_sq      = int'(rng.next() % 128) - 64;
    drive_present = rng.chance(50);
    if (inject_due(ch)) begin
      drive_apply = 1'b1;
      drive_stamp = next_stamp[ch];
      next_stamp[ch] = (next_stamp[ch] + 1) & 16'hffff;
      ctl_state[ch] = CTL_IN_FLIGHT;
      return 1'b1;
    end
    while (acts[ch].size() != 0 && acts[ch][0].kind == ACT_COMMIT && ctl_state[ch] == CTL_IDLE) begin
      action act = acts[ch].pop_front();
      int    n_c = (next_stamp[ch] + act.offset) & 16'hffff;
      if (act.ahead >= 0) begin
        n_c = next_stamp[ch];
        for (int n = 0; n < act.ahead; n++) n_c = (n_c + acts[ch][n].step) & 16'hffff;
      end
      pending[ch] = act.set;
      load_shadow(ch, act.set);
      req_want[ch]          = 1'b1;
      stamp_want[ch]        = 16'(n_c);
      refs[ch].commit       = 1'b1;
      refs[ch].commit_stamp = n_c;
      drop_early[ch]        = rng.chance(50);
      ctl_state[ch]         = CTL_WAIT_IDLE;
    end
    if (gated(ch)) return 1'b0;
    drive_act = acts[ch].pop_front();
    if (drive_act.kind == ACT_COMMIT) begin
      refused++;
      return 1'b0;
    end
    if (drive_act.kind == ACT_FLUSH) begin
      // a flush that replaces a commit may drop the request at once, or hold it until the marker retires
      if (ctl_state[ch] == CTL_WAIT_IDLE && (drive_act.offset != 0 || rng.chance(50)))
        drop_request(ch);
      pending[ch] = drive_act.set;
      load_shadow(ch, drive_act.set);
      drive_apply    = 1'b1;
      drive_flush    = 1'b1;
      drive_stamp    = next_stamp[ch];
      next_stamp[ch] = (next_stamp[ch] + 1) & 16'hffff;
      ctl_state[ch]  = CTL_IN_FLIGHT;
      return 1'b1;
    end
    drive_stamp    = next_stamp[ch];
    drive_si       = drive_act.si;
    drive_sq       = drive_act.sq;
    drive_present  = drive_act.present;
    next_stamp[ch] = (next_stamp[ch] + drive_act.step) & 16'hffff;
    if (ctl_state[ch] == CTL_WAIT_INJECT && countdown[ch] > 0) countdown[ch]--;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in.valid <= 1'b0;
      drive_valid = 1'b0;
      last_ch     = -1;
    end else begin
      // handshake of the cycle that ends now
      if (drive_valid && in.ready) begin
        if (drive_apply) begin
          refs[drive_ch].apply(drive_stamp, drive_flush, pending[drive_ch]);
        end else begin
          automatic int made = refs[drive_ch].jobs.size();
          refs[drive_ch].step(drive_act.si, drive_act.sq, drive_act.present, drive_stamp);
          for (int n = made; n < refs[drive_ch].jobs.size(); n++) begin
            if (refs[drive_ch].jobs[n].kind == EXP_BLOCK)
              outstanding[drive_ch][refs[drive_ch].jobs[n].half]++;
          end
        end
        driven++;
        last_ch     = drive_ch;
        drive_valid = 1'b0;
      end

      // next item
      if (!drive_valid && !rng.chance(idle_percent)) begin
        automatic int ch = pick_channel();
        if (ch >= 0 && prepare(ch)) begin
          drive_valid = 1'b1;
        end
      end

      in.valid     <= drive_valid;
      in.hdr.ch    <= CH_W'(drive_ch);
      in.hdr.kind  <= drive_apply ? KIND_APPLY : KIND_DATA;
      in.hdr.flush <= drive_flush;
      in.hdr.stamp <= 16'(drive_stamp);
      in.soft_i    <= 7'(drive_si);
      in.soft_q    <= 7'(drive_sq);
      in.present   <= drive_present;
    end
  end

  // PARK REPORTS
  always @(posedge clk) begin
    if (rst_n && park.report_valid) begin
      automatic int ch = int'(park.report_ch);
      checks++;
      reports++;
      if (refs[ch].parks.size() == 0) begin
        fail($sformatf("channel %0d parked at %0d, not expected", ch, park.report_stamp));
      end else begin
        automatic int stamp = refs[ch].parks.pop_front();
        if (stamp != int'(park.report_stamp)) begin
          fail($sformatf("channel %0d parked at %0d, expected %0d", ch, park.report_stamp, stamp));
        end
      end
      if (ctl_state[ch] == CTL_WAIT_IDLE) begin
        ctl_state[ch] = CTL_WAIT_INJECT;
        countdown[ch] = rng.range(0, 6);
        if (drop_early[ch]) req_want[ch] = 1'b0;
      end
    end
  end

  // DECODER
  typedef struct {
    bit valid;
    int expected;
    int t;
  } read_t;

  bit     dec_busy;
  exp_job dec_job;
  int     dec_ch;
  int     dec_t;
  read_t  read_pipe     [2];
  int     ready_percent;
  int     read_percent;
  int     jobs_seen;
  int     blocks_read;

  always @(posedge clk) begin
    if (!rst_n) begin
      out.ready <= 1'b0;
      dil.en    <= 1'b0;
      dec_busy = 1'b0;
      read_pipe[0].valid = 1'b0;
      read_pipe[1].valid = 1'b0;
    end else begin
      // read data of the address two cycles back
      if (read_pipe[1].valid) begin
        checks++;
        if (int'(dil.data) != read_pipe[1].expected) begin
          fail($sformatf(
               "channel %0d half %0d symbol %0d: read %h, expected %h",
               dec_ch,
               dec_job.half,
               read_pipe[1].t,
               dil.data,
               read_pipe[1].expected
               ));
        end
      end
      read_pipe[1]       = read_pipe[0];
      read_pipe[0].valid = dil.en;
      read_pipe[0].t     = dec_t - 1;
      if (dil.en) read_pipe[0].expected = dec_job.cells[dec_t-1];

      // job taken in the cycle that ends now
      if (out.valid && out.ready) begin
        automatic int ch = int'(out.hdr.ch);
        exp_job job;
        jobs_seen++;
        checks++;
        if (refs[ch].jobs.size() == 0) begin
          fail($sformatf("channel %0d: unexpected job %s", ch, out.job.name()));
        end else begin
          job = refs[ch].jobs.pop_front();
          check_job(ch, job);
          if (vector_mode && ch == 0 && out.hdr.kind == KIND_DATA) check_model_job(job);
          if (job.kind == EXP_BLOCK) begin
            dec_busy = 1'b1;
            dec_job  = job;
            dec_ch   = ch;
            dec_t    = 0;
          end
          if (job.kind == EXP_APPLY) begin
            ctl_state[ch] = CTL_IDLE;
            req_want[ch]  = 1'b0;
          end
        end
      end

      // block reads in row order
      dil.en <= 1'b0;
      if (dec_busy) begin
        if (dec_t < dec_job.rows * dec_job.cols) begin
          if (rng.chance(read_percent)) begin
            dil.en   <= 1'b1;
            dil.ch   <= CH_W'(dec_ch);
            dil.half <= 1'(dec_job.half);
            dil.row  <= 4'(dec_t / dec_job.cols);
            dil.col  <= 4'(dec_t % dec_job.cols);
            dec_t++;
          end
        end else if (!read_pipe[0].valid && !read_pipe[1].valid) begin
          outstanding[dec_ch][dec_job.half]--;
          blocks_read++;
          dec_busy = 1'b0;
        end
      end
      out.ready <= !dec_busy && rng.chance(ready_percent);
    end
  end

  task automatic check_job(int ch, exp_job job);
    bit match;
    case (job.kind)
      EXP_OPEN: match = out.hdr.kind == KIND_DATA && out.job == JOB_OPEN;
      EXP_BLOCK:
      match = out.hdr.kind == KIND_DATA && out.job == JOB_BLOCK && int'(out.half) == job.half &&
                         int'(out.rows) == job.rows && int'(out.cols) == job.cols;
      EXP_CLOSE:
      match = out.hdr.kind == KIND_DATA && out.job == JOB_CLOSE && int'(out.cause) == job.cause;
      default: match = out.hdr.kind == KIND_APPLY && out.hdr.flush == job.flush;
    endcase
    if (!match || int'(out.hdr.stamp) != job.stamp) begin
      fail($sformatf(
           "channel %0d: job %s half %0d %0dx%0d cause %0d kind %0d flush %0d stamp %0d, expected %s",
           ch,
           out.job.name(),
           out.half,
           out.rows,
           out.cols,
           out.cause,
           out.hdr.kind,
           out.hdr.flush,
           out.hdr.stamp,
           job.show()
           ));
    end
  endtask

  // FEEDBACK AND EVENTS
  logic fb_epoch   [NUM_CH];
  int   fb_consumed[NUM_CH];
  int   fb_history [NUM_CH];
  int   onsets     [NUM_CH];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        fb_epoch[ch]    = 1'b0;
        fb_consumed[ch] = 0;
        fb_history[ch]  = 0;
        onsets[ch]      = 0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (fb.epoch[ch] !== fb_epoch[ch] || int'(fb.consumed[ch]) != fb_consumed[ch] ||
            int'(fb.history[ch]) != fb_history[ch]) begin
          checks++;
          if (refs[ch].snaps.size() == 0) begin
            fail($sformatf("channel %0d: feedback changed unexpectedly", ch));
          end else begin
            automatic fb_snap_t snap = refs[ch].snaps.pop_front();
            if (snap.epoch !== fb.epoch[ch] || snap.consumed != int'(fb.consumed[ch]) ||
                snap.history != int'(fb.history[ch])) begin
              fail($sformatf(
                   "channel %0d: feedback epoch %0d consumed %0d history %h, expected %0d %0d %h",
                   ch,
                   fb.epoch[ch],
                   fb.consumed[ch],
                   fb.history[ch],
                   snap.epoch,
                   snap.consumed,
                   snap.history
                   ));
            end
          end
          fb_epoch[ch]    = fb.epoch[ch];
          fb_consumed[ch] = int'(fb.consumed[ch]);
          fb_history[ch]  = int'(fb.history[ch]);
        end
      end
      if (evt.fade_onset) onsets[evt.fade_ch]++;
    end
  end

  // PHASES
  function automatic bit drained();
    if (drive_valid || dec_busy || out.valid) return 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (acts[ch].size() != 0 || refs[ch].jobs.size() != 0 || refs[ch].parks.size() != 0 ||
          refs[ch].snaps.size() != 0)
        return 1'b0;
      if (ctl_state[ch] != CTL_IDLE) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drained(string phase);
    int stable = 0;
    while (stable < 50) begin
      @(posedge clk);
      stable = drained() ? stable + 1 : 0;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      checks++;
      if (onsets[ch] != refs[ch].onsets) begin
        fail($sformatf(
             "%s: channel %0d fade onsets %0d, expected %0d", phase, ch, onsets[ch], refs[ch].onsets
             ));
      end
    end
    $display(
        "%0t: phase %s done, %0d items, %0d jobs, %0d blocks read, %0d park reports, %0d commits refused",
        $time, phase, driven, jobs_seen, blocks_read, reports, refused);
  endtask

  // Counts of end causes per channel, for the intended outcome of directed bursts
  int intended[NUM_CH][4];
  int start_count[NUM_CH][4];

  function automatic void mark_causes();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int cause = 0; cause < 4; cause++) begin
        start_count[ch][cause] = refs[ch].causes[cause];
        intended[ch][cause] = 0;
      end
    end
  endfunction

  task automatic check_causes(string phase);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int cause = 0; cause < 4; cause++) begin
        checks++;
        if (refs[ch].causes[cause] - start_count[ch][cause] != intended[ch][cause]) begin
          fail($sformatf(
               "%s: channel %0d cause %0d closed %0d bursts, built for %0d",
               phase,
               ch,
               cause,
               refs[ch].causes[cause] - start_count[ch][cause],
               intended[ch][cause]
               ));
        end
      end
    end
  endtask

  // DIRECTED BURSTS
  task automatic phase_clean();
    mark_causes();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      frm_set set = random_set();
      if (ch == 0) begin
        // smallest legal block with the longest postamble and window
        set.post_len = 32;
        set.post_win = 4;
        set.rows     = 6;
        set.cols     = 6;
      end else if (ch == 1) begin
        set.rows = 16;
        set.cols = 16;
        set.max_blocks = 2;
      end
      set.max_blocks = set.max_blocks < 2 ? 2 : set.max_blocks;
      set.fade_limit = set.fade_limit < 8 ? 8 : set.fade_limit;
      clear_patterns(set);
      add_control(ch, ACT_FLUSH, set);
      add_noise(ch, rng.range(0, 40));

      // postamble at every offset of the window, after one or more blocks
      for (int offset = 0; offset <= set.post_win; offset++) begin
        int blocks = rng.range(1, set.max_blocks);
        add_burst(ch, set, blocks * set.rows * set.cols + offset, 1'b1, 4);
        add_noise(ch, rng.range(3, 30));
        intended[ch][CAUSE_NORMAL]++;
      end

      // missing postamble
      add_burst(ch, set, set.max_blocks * set.rows * set.cols + set.post_len + set.post_win, 1'b0,
                4);
      add_noise(ch, 40);
      intended[ch][CAUSE_NO_POSTAMBLE]++;

      // postamble after the last window
      add_burst(ch, set, set.max_blocks * set.rows * set.cols + set.post_win + 1, 1'b1, 4);
      add_noise(ch, 40);
      intended[ch][CAUSE_NO_POSTAMBLE]++;

      // long fade, then short fades that the burst survives
      add_burst(ch, set, set.rows * set.cols + set.fade_limit + 10, 1'b0, 4, 5, set.fade_limit + 1);
      add_noise(ch, 40);
      intended[ch][CAUSE_LOST]++;
      add_burst(ch, set, set.rows * set.cols, 1'b1, 4, 3, set.fade_limit);
      add_noise(ch, 20);
      intended[ch][CAUSE_NORMAL]++;

      // a postamble inside the first block is not searched
      for (int n = 0; n < 32; n++) add_point(ch, 4, 4);
      for (int n = 0; n < set.sync_len; n++) add_point(ch, 2 * set.sync[n], 4);
      for (int n = 0; n < set.rows * set.cols; n++) begin
        if (n < set.post_len) add_point(ch, 2 * set.post[n], 4);
        else add_point(ch, 2 * rng.range(0, 3) + 1, 4);
      end
      for (int n = 0; n < set.post_len; n++) add_point(ch, 2 * set.post[n], 4);
      add_noise(ch, 20);
      intended[ch][CAUSE_NORMAL]++;

      // errors in the sync word and postamble that the threshold tolerates
      begin
        frm_set noisy = set.copy();
        noisy.sync[0] = (set.sync[0] + 1) % 4;
        noisy.post[1] = (set.post[1] + 2) % 4;
        if (set.sync_len >= 24 && set.post_len >= 24 && set.sync_thr <= 10 && set.post_thr <= 10) begin
          add_burst(ch, noisy, set.rows * set.cols, 1'b1, 6);
          intended[ch][CAUSE_NORMAL]++;
        end
      end
      add_noise(ch, 20);
    end
  endtask

  // Flushes in and out of bursts, and commits that land around a sync word
  task automatic phase_markers();
    mark_causes();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      frm_set set = refs[ch].cfg.copy();
      frm_set next = random_set();
      int     length;

      // flush outside a burst, then inside one
      add_control(ch, ACT_FLUSH, set);
      add_noise(ch, 10);
      add_burst(ch, set, set.rows * set.cols + 3, 1'b0, 3);
      add_control(ch, ACT_FLUSH, set);
      intended[ch][CAUSE_TRUNCATED]++;
      add_noise(ch, 30);

      // commit that arms during the prefix: the channel must not park before the burst ends
      add_control(ch, ACT_COMMIT, next, 0);
      add_burst(ch, set, set.rows * set.cols, 1'b1, 3);
      intended[ch][CAUSE_NORMAL]++;
      add_noise(ch, 60);

      // commit that arms on the last sync symbol, with present high all the way
      length = 32 + next.sync_len;
      add_noise(ch, 5, 1'b0);
      add_control(ch, ACT_COMMIT, set, (length - 1) * 16);
      add_burst(ch, next, next.rows * next.cols, 1'b1, 3);
      intended[ch][CAUSE_NORMAL]++;
      add_noise(ch, 60);

      // flush that replaces a commit which never parks, because present stays high
      add_control(ch, ACT_COMMIT, next, 0);
      add_noise(ch, 10, 1'b1, 3);
      add_control(ch, ACT_FLUSH, set);
      add_noise(ch, 30);

      // flush right behind the symbol that arms and parks, with the request dropped at once
      add_control(ch, ACT_COMMIT, next, 0, 1'b0, 4);
      add_noise(ch, 4, 1'b1, 3);
      add_noise(ch, 1, 1'b0, 3);
      add_control(ch, ACT_FLUSH, set, 1);
      add_noise(ch, 30);
    end
  endtask

  // Block shape with a postamble and window that still fit, and patterns to match
  function automatic void set_shape(frm_set set, int rows, int cols);
    set.rows = rows;
    set.cols = cols;
    if (set.post_len + set.post_win > rows * cols) begin
      set.post_len = 8;
      set.post_win = rng.range(0, 4);
    end
    clear_patterns(set);
  endfunction

  // A flush right behind a completed block whose job the decoder has not taken. The restarted channel
  // must fill the other half first, so the decoder is held until its first block is pushed.
  task automatic phase_flush_half(int ch, int queued_half, int flushed_rows, int flushed_cols,
                                  int restarted_rows, int restarted_cols);
    frm_set flushed = random_set();
    frm_set restarted = random_set();
    int     saved_ready = ready_percent;
    int     blocks = 0;
    int     waited = 0;
    flushed.max_blocks = 2;
    set_shape(flushed, flushed_rows, flushed_cols);
    set_shape(restarted, restarted_rows, restarted_cols);

    // the new set, and one block to steer the pointer into the half under test
    add_control(ch, ACT_FLUSH, flushed);
    if (refs[ch].half != queued_half) begin
      add_burst(ch, flushed, flushed.rows * flushed.cols, 1'b1, 3);
    end
    add_noise(ch, rng.range(1, 10));
    wait_drained("flush half, set up");

    // A flush is accepted only after the previous marker has left, so the decoder is held from here.
    mark_causes();
    ready_percent = 0;
    add_burst(ch, flushed, flushed.rows * flushed.cols, 1'b0, 3);
    add_control(ch, ACT_FLUSH, restarted);
    add_burst(ch, restarted, restarted.rows * restarted.cols + rng.range(0, restarted.post_win),
              1'b1, 3);
    add_noise(ch, 20);
    intended[ch][CAUSE_TRUNCATED]++;
    intended[ch][CAUSE_NORMAL]++;

    // both blocks pushed while the first is still queued
    while (blocks < 2 && waited < 100_000) begin
      @(posedge clk);
      waited++;
      blocks = 0;
      foreach (refs[ch].jobs[n]) if (refs[ch].jobs[n].kind == EXP_BLOCK) blocks++;
    end
    checks++;
    if (blocks < 2)
      fail($sformatf("flush half: channel %0d pushed %0d blocks with the decoder held", ch, blocks
           ));
    repeat (100) @(posedge clk);
    ready_percent = saved_ready;
    wait_drained($sformatf("flush half %0d on channel %0d", queued_half, ch));
    check_causes("flush half");
  endtask

  // Sync words that start at the restart, so the window reaches back before it
  task automatic phase_restart(int rounds);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int n = 0; n < rounds; n++) begin
        frm_set set = random_set();
        int     length = rng.range(1, set.sync_len + 3);
        set.sync_thr = rng.chance(20) ? 16 : rng.range(6, 14);
        add_control(ch, ACT_FLUSH, set);
        for (int i = 0; i < length; i++) begin
          if (i < set.sync_len && rng.chance(75)) add_point(ch, 2 * set.sync[i], rng.range(0, 20));
          else add_point(ch, rng.range(0, 7), 20);
        end
        add_noise(ch, set.fade_limit + 2);
      end
    end
  endtask

  // Sync words that are lost two symbols later, on every channel while the decoder takes no job, so
  // that the job queue fills while several jobs are still in the pipeline
  task automatic phase_stall(int bursts);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      frm_set set = random_set();
      set.sync_len   = 8;
      set.fade_limit = 1;
      clear_patterns(set);
      add_control(ch, ACT_FLUSH, set);
      for (int n = 0; n < bursts; n++) begin
        for (int i = 0; i < set.sync_len; i++) add_point(ch, 2 * set.sync[i], 2);
        add_noise(ch, 2, 1'b0, 2);
      end
      add_noise(ch, 10);
    end
  endtask

  // Random traffic with errors, fades, markers and commits
  task automatic phase_random(int bursts);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      frm_set set = refs[ch].cfg.copy();
      for (int n = 0; n < bursts; n++) begin
        int choice = rng.range(0, 99);
        if (rng.chance(10)) set.post_thr = 16;
        if (choice < 8) begin
          set = random_set(rng.chance(30));
          add_control(ch, ACT_FLUSH, set);
        end else if (choice < 16) begin
          frm_set next = random_set(rng.chance(30));
          add_control(ch, ACT_COMMIT, next, rng.range(-64, 400), 1'b1);
          set = next;
        end
        add_noise(ch, rng.range(0, 20), rng.chance(20), rng.range(2, 40));
        add_burst(ch, set, rng.range(1, set.max_blocks + 1) * set.rows * set.cols + rng.range(-4, 40
                  ), rng.chance(70), rng.range(0, 20), rng.chance(30) ? rng.range(0, 60) : -1,
                  rng.range(1, set.fade_limit + 3), rng.chance(50));
      end
      add_noise(ch, 60);
    end
  endtask

  // MODEL VECTORS
  // Symbols and jobs that the bit-exact model's framer made for one channel, driven on channel 0.
  class model_job;
    int kind;
    int half;
    int cause;
    int cells [];
  endclass

  model_job model_jobs  [$];
  int       vector_jobs;

  task automatic phase_vectors(string path);
    int     fd;
    int     count;
    string  tag;
    frm_set set = new();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open model vectors %s", path));
      return;
    end
    begin
      string header;
      count = $fgets(header, fd);  // the line that names the generator
    end
    count = $fscanf(
        fd,
        "%s %d %d %d %d %d %d %d %d %d",
        tag,
        set.rows,
        set.cols,
        set.max_blocks,
        set.sync_len,
        set.sync_thr,
        set.post_len,
        set.post_thr,
        set.post_win,
        set.fade_limit
    );
    for (int i = 0; i < 32; i++) count = $fscanf(fd, "%d", set.sync[i]);
    for (int i = 0; i < 32; i++) count = $fscanf(fd, "%d", set.post[i]);
    model_jobs.delete();
    add_control(0, ACT_FLUSH, set);
    while (1) begin
      int a;
      int b;
      int c;
      count = $fscanf(fd, "%s", tag);
      if (count != 1) break;
      if (tag == "S") begin
        count = $fscanf(fd, "%d %d %d", a, b, c);
        add_sym(0, a, b, c != 0);
      end else if (tag == "J") begin
        model_job job = new();
        count = $fscanf(fd, "%d %d %d %d", job.kind, job.half, job.cause, a);
        job.cells = new[a];
        foreach (job.cells[t]) count = $fscanf(fd, "%d", job.cells[t]);
        model_jobs.push_back(job);
      end
    end
    $fclose(fd);
    vector_mode = 1'b1;
    $display("model vectors: %0d symbols, %0d jobs", acts[0].size(), model_jobs.size());
  endtask

  task automatic check_model_job(exp_job job);
    model_job expected;
    checks++;
    vector_jobs++;
    if (model_jobs.size() == 0) begin
      fail("model vectors: more jobs than the model made");
      return;
    end
    expected = model_jobs.pop_front();
    if (int'(out.job) != expected.kind || (out.job == JOB_BLOCK && int'(out.half) != expected.half) ||
        (out.job == JOB_CLOSE && int'(out.cause) != expected.cause)) begin
      fail($sformatf(
           "model vectors: job %s half %0d cause %0d, model %0d %0d %0d",
           out.job.name(),
           out.half,
           out.cause,
           expected.kind,
           expected.half,
           expected.cause
           ));
    end
    if (out.job == JOB_BLOCK) begin
      if (expected.cells.size() != job.cells.size()) begin
        fail("model vectors: block size differs");
      end else begin
        foreach (job.cells[t]) begin
          if (job.cells[t] != expected.cells[t]) begin
            fail($sformatf(
                 "model vectors: cell %0d %h, model %h", t, job.cells[t], expected.cells[t]));
          end
        end
      end
    end
  endtask

  // RESET
  // The references are replaced one edge into the reset, when every monitor already sees it.
  task automatic reset_all(int cycles);
    rst_n <= 1'b0;
    @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      frm_set set = new();
      req_want[ch]   = 1'b0;
      stamp_want[ch] = 16'(rng.next());
      refs[ch]       = new(set);
      acts[ch].delete();
      ctl_state[ch]   = CTL_IDLE;
      countdown[ch]   = 0;
      outstanding[ch] = '{0, 0};
      next_stamp[ch]  = rng.range(0, 65535);
    end
    vector_mode = 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // POWER-UP SET
  // The configuration store is not reset. The last channel's power-up set gets a sync word of 4
  // symbols, below the legal 8, and one present symbol reaches that channel ahead of its first
  // marker, so a correlation is planned on the power-up set. The channel must read as idle.
  localparam int UNLOADED_CH = NUM_CH - 1;
  localparam int UNLOADED_SYNC_LEN = 4;

  task automatic set_unloaded_sync_len();
    rdm_frm_pkg::cfg_t word;
    word          = u_dut.u_cfg.g_flop.mem[UNLOADED_CH];
    word.sync_len = UNLOADED_SYNC_LEN;
    force u_dut.u_cfg.g_flop.mem[UNLOADED_CH] = word;
    release u_dut.u_cfg.g_flop.mem[UNLOADED_CH];
  endtask

  task automatic case_unloaded_set();
    rdm_frm_pkg::cfg_t word;
    word = u_dut.u_cfg.g_flop.mem[UNLOADED_CH];
    checks++;
    if (word.sync_len != UNLOADED_SYNC_LEN) begin
      fail($sformatf("power-up sync length %0d not held until reset ends", word.sync_len));
    end
    add_noise(UNLOADED_CH, 1, 1'b1);
    phase_clean();
    wait_drained("unloaded set");
    check_causes("unloaded set");
  endtask

  // MAIN
  initial begin
    string       vectors;
    string       case_name;
    int unsigned seed;
    // the simulator's own seed drives the stimulus unless +seed is given
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom();
    rng           = new(seed);
    errors        = 0;
    checks        = 0;
    grant_percent = 60;
    ready_percent = 70;
    read_percent  = 90;
    same_percent  = 40;
    idle_percent  = 20;
    $display("tb_frm: NUM_CH %0d, seed %0d", NUM_CH, seed);

    if ($value$plusargs("case=%s", case_name)) begin
      if (case_name == "unloaded_set") begin
        set_unloaded_sync_len();
        reset_all(5);
        case_unloaded_set();
      end else begin
        fail($sformatf("no case named %s", case_name));
      end
      finish_run();
    end

    reset_all(5);
    phase_clean();
    wait_drained("clean");
    check_causes("clean");

    phase_markers();
    wait_drained("markers");
    check_causes("markers");

    phase_flush_half(0, 0, 8, 8, 4, 4);
    phase_flush_half(0, 1, 16, 16, 2, 8);
    phase_flush_half(NUM_CH - 1, 1, 4, 4, 16, 16);
    phase_flush_half(NUM_CH - 1, 0, 16, 1, 16, 1);

    phase_restart(25);
    wait_drained("restart windows");

    ready_percent = 0;
    idle_percent  = 0;
    phase_stall(12);
    repeat (20000) @(posedge clk);
    ready_percent = 2;
    wait_drained("stalled decoder");

    ready_percent = 30;
    same_percent  = 70;
    idle_percent  = 0;
    phase_random(12);
    wait_drained("random, slow decoder, bunched channels");

    ready_percent = 90;
    same_percent  = 20;
    idle_percent  = 40;
    grant_percent = 20;
    phase_random(8);
    // reset in mid-traffic, then a marker in the first cycle after it
    repeat (3000) @(posedge clk);
    idle_percent = 0;
    reset_all(3);
    phase_clean();
    wait_drained("after reset");
    check_causes("after reset");

    if ($value$plusargs("vectors=%s", vectors)) begin
      reset_all(2);
      phase_vectors(vectors);
      wait_drained("model vectors");
      checks++;
      if (model_jobs.size() != 0)
        fail($sformatf("model vectors: %0d jobs missing", model_jobs.size()));
      $display("model vectors: %0d jobs matched", vector_jobs);
    end

    finish_run();
  end

  task automatic finish_run();
    $display("tb_frm: %0d checks, %0d errors", checks, errors);
    if (errors != 0 || checks < 1000) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  endtask

  function automatic void show_state();
    $display("driver: valid %0d channel %0d apply %0d, input ready %0d, decoder busy %0d",
             drive_valid, drive_ch, drive_apply, in.ready, dec_busy);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      $display(
          "channel %0d: control %s countdown %0d, %0d actions (head %0d), %0d jobs, %0d parks, %0d feedback, halves %0d %0d, payload %0d half %0d",
          ch, ctl_state[ch].name(), countdown[ch], acts[ch].size(),
          acts[ch].size() != 0 ? int'(acts[ch][0].kind) : -1, refs[ch].jobs.size(),
          refs[ch].parks.size(), refs[ch].snaps.size(), outstanding[ch][0], outstanding[ch][1],
          refs[ch].payload, refs[ch].half);
    end
  endfunction

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      show_state();
      $fatal(1, "watchdog: %0d cycles, TEST FAILED", cycle);
    end
  end

  initial cycle = 0;

endmodule

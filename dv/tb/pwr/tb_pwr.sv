// Power detector testbench against vectors from the bit-exact model.
module tb_pwr;
  import rdm_pkg::*;

  parameter int unsigned NUM_CH = 48;

  localparam int MAX_CYCLES = 400_000;
  localparam int DRAIN_CYCLES = 300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  rdm_chan_pwr_if in_if ();
  rdm_pwr_tim_if out_if ();
  rdm_shadow_rd_if shadow_if ();
  logic overflow;
  rdm_overflow_if overflow_flags ();

  assign overflow = overflow_flags.pwr_flag;

  rdm_pwr #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_if),
      .out     (out_if),
      .shadow  (shadow_if),
      .overflow(overflow_flags.pwr)
  );

  // RANDOM SOURCE
  // A local generator keeps the stimulus identical in both simulators for one seed.
  class tb_rng;
    logic [31:0] state;

    function new(logic [31:0] seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1;
    endfunction

    function logic [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function int range(int low, int high);
      return low + int'(next() % 32'(high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // VECTORS
  typedef struct packed {
    logic               apply;
    logic [CH_W-1:0]    ch;
    logic               flush;
    logic [STAMP_W-1:0] stamp;
    logic [31:0]        det_thr;
    logic [31:0]        fade_thr;
    logic [SAMP_W-1:0]  i;
    logic [SAMP_W-1:0]  q;
    logic               present;
    logic [LEVEL_W-1:0] level;
  } vector_t;

  vector_t vectors[$];

  function automatic void read_vectors(string path);
    int      fd;
    int      count;
    string   line;
    byte     tag;
    int      ch;
    int      flush;
    int      stamp;
    longint  det_thr;
    longint  fade_thr;
    int      i;
    int      q;
    int      present;
    int      level;
    vector_t item;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vectors %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      tag  = line[0];
      item = '0;
      if (tag == "A") begin
        count = $sscanf(line, "A %d %d %d %d %d", ch, flush, stamp, det_thr, fade_thr);
        if (count != 5) $fatal(1, "bad vector line: %s", line);
        item.apply    = 1'b1;
        item.flush    = flush[0];
        item.det_thr  = det_thr[31:0];
        item.fade_thr = fade_thr[31:0];
      end else if (tag == "D") begin
        count = $sscanf(line, "D %d %d %d %d %d %d", ch, stamp, i, q, present, level);
        if (count != 6) $fatal(1, "bad vector line: %s", line);
        item.i       = i[SAMP_W-1:0];
        item.q       = q[SAMP_W-1:0];
        item.present = present[0];
        item.level   = level[LEVEL_W-1:0];
      end else begin
        $fatal(1, "bad vector line: %s", line);
      end
      if (ch >= NUM_CH) $fatal(1, "vector channel %0d is outside NUM_CH", ch);
      item.ch    = ch[CH_W-1:0];
      item.stamp = stamp[STAMP_W-1:0];
      vectors.push_back(item);
    end
    $fclose(fd);
  endfunction

  // TESTBENCH STATE
  tb_rng rng_drive;
  tb_rng rng_ready;
  tb_rng rng_shadow;

  vector_t        expected [NUM_CH]                                      [$];
  int             in_flight[NUM_CH];  // markers accepted and not yet out
  logic    [31:0] det_thr  [NUM_CH];
  logic    [31:0] fade_thr [NUM_CH];

  int errors;
  int reports;
  int max_reports;
  int compared;
  int markers_compared;
  int shadow_reads;
  int stalled_cycles;
  int cycle;
  int drive_index;
  int gap_left;
  int reset_left;
  int ready_percent;
  int stall_left;

  function automatic void fail(string text);
    errors++;
    if (reports < max_reports) begin
      reports++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void clear_state();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expected[ch].delete();
      in_flight[ch] = 0;
    end
    drive_index = 0;
    gap_left    = 0;
  endfunction

  // SHADOW STORE SERVER
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [3:0]      word;
    int              due;
  } shadow_read_t;

  shadow_read_t shadow_pending[$];
  bit           grant_open;
  int           last_due;

  assign shadow_if.gnt = rst_n && shadow_if.req && grant_open;

  function automatic logic [31:0] shadow_data(logic [CH_W-1:0] ch, logic [3:0] word);
    if (word == 4'(SH_DET_THR)) return det_thr[ch];
    if (word == 4'(SH_FADE_THR)) return fade_thr[ch];
    return rng_shadow.next();
  endfunction

  // Read requests are taken at the rising edge and answered in order one to four cycles later.
  always @(posedge clk) begin
    shadow_read_t read;
    if (rst_n && shadow_if.req && shadow_if.gnt) begin
      shadow_reads++;
      if (shadow_if.word != 4'(SH_DET_THR) && shadow_if.word != 4'(SH_FADE_THR)) begin
        fail($sformatf("shadow read of word %0d", shadow_if.word));
      end
      if (in_flight[shadow_if.ch] == 0 &&
          !(in_if.valid && in_if.hdr.kind == KIND_APPLY && in_if.hdr.ch == shadow_if.ch)) begin
        fail($sformatf("shadow read for channel %0d without a marker", shadow_if.ch));
      end
      read.ch   = shadow_if.ch;
      read.word = shadow_if.word;
      read.due  = cycle + 1 + rng_shadow.range(0, 3);
      if (read.due <= last_due) read.due = last_due + 1;
      last_due = read.due;
      shadow_pending.push_back(read);
    end
  end

  task automatic drive_shadow();
    shadow_read_t read;
    grant_open = rng_shadow.chance(40);
    shadow_if.rvalid = 1'b0;
    shadow_if.rdata = rng_shadow.next();
    if (shadow_pending.size() != 0 && shadow_pending[0].due <= cycle + 1) begin
      read = shadow_pending.pop_front();
      shadow_if.rvalid = 1'b1;
      shadow_if.rdata = shadow_data(read.ch, read.word);
    end
  endtask

  // INPUT DRIVER
  bit in_taken;

  task automatic present_item(vector_t item);
    in_if.valid     = 1'b1;
    in_if.hdr.ch    = item.ch;
    in_if.hdr.kind  = item.apply ? KIND_APPLY : KIND_DATA;
    in_if.hdr.flush = item.flush;
    in_if.hdr.stamp = item.stamp;
    in_if.i         = item.i;
    in_if.q         = item.q;

    // A marker carries no sample, so its data fields are noise the unit must ignore.
    if (item.apply) begin
      in_if.i = 16'(rng_drive.next());
      in_if.q = 16'(rng_drive.next());
    end
  endtask

  task automatic drive_input();
    vector_t item;
    if (in_if.valid && in_taken) begin
      item = vectors[drive_index];
      expected[item.ch].push_back(item);
      if (item.apply) in_flight[item.ch]++;
      drive_index++;
      in_if.valid = 1'b0;
      gap_left = rng_drive.chance(60) ? 0 : rng_drive.range(1, 12);
    end
    if (in_if.valid || drive_index >= vectors.size()) return;
    if (gap_left > 0) begin
      gap_left--;
      in_if.hdr = item_hdr_t'(rng_drive.next());
      in_if.i   = 16'(rng_drive.next());
      in_if.q   = 16'(rng_drive.next());
      return;
    end

    // A channel's next marker waits for its previous one, as the apply handshake does.
    item = vectors[drive_index];
    if (item.apply) begin
      if (in_flight[item.ch] != 0) return;
      det_thr[item.ch]  = item.det_thr;
      fade_thr[item.ch] = item.fade_thr;
    end
    present_item(item);
  endtask

  // OUTPUT READY
  task automatic drive_ready();
    if (stall_left > 0) begin
      stall_left--;
      out_if.ready = 1'b0;
    end else if (rng_ready.chance(1)) begin
      stall_left   = rng_ready.range(10, 120);
      out_if.ready = 1'b0;
    end else begin
      if (rng_ready.chance(1)) ready_percent = rng_ready.chance(50) ? 100 : rng_ready.range(20, 90);
      out_if.ready = rng_ready.chance(ready_percent);
    end
  endtask

  // Every testbench signal changes at the falling edge, so each handshake is settled at the rising one.
  always @(negedge clk) begin
    if (reset_left > 0) begin
      reset_left--;
      rst_n            = 1'b0;
      in_if.valid      = 1'b0;
      out_if.ready     = 1'b0;
      shadow_if.rvalid = 1'b0;
      shadow_pending.delete();
      clear_state();
    end else begin
      rst_n = 1'b1;
      drive_input();
      drive_ready();
      drive_shadow();
    end
  end

  // MONITOR AND SCOREBOARD
  logic    rst_seen = 1'b0;
  logic    out_held;
  vector_t out_last;

  function automatic vector_t out_item();
    vector_t item;
    item         = '0;
    item.apply   = out_if.hdr.kind == KIND_APPLY;
    item.ch      = out_if.hdr.ch;
    item.flush   = out_if.hdr.flush;
    item.stamp   = out_if.hdr.stamp;
    item.i       = out_if.i;
    item.q       = out_if.q;
    item.present = out_if.present;
    item.level   = out_if.level;
    return item;
  endfunction

  function automatic string show(vector_t item);
    logic signed [SAMP_W-1:0] i;
    logic signed [SAMP_W-1:0] q;
    i = item.i;
    q = item.q;
    if (item.apply)
      return $sformatf("APPLY ch %0d flush %0d stamp %0d", item.ch, item.flush, item.stamp);
    return $sformatf(
        "DATA ch %0d stamp %0d i %0d q %0d present %0d level %0d",
        item.ch,
        item.stamp,
        i,
        q,
        item.present,
        item.level
    );
  endfunction

  task automatic check_output(vector_t seen);
    vector_t want;
    bit      same;
    if (expected[seen.ch].size() == 0) begin
      fail($sformatf("unexpected output %s", show(seen)));
      return;
    end
    want = expected[seen.ch].pop_front();
    if (want.apply) begin
      same = seen.apply && seen.flush == want.flush && seen.stamp == want.stamp;
      markers_compared++;
      if (same) in_flight[seen.ch]--;
    end else begin
      same = !seen.apply && !seen.flush && seen.stamp == want.stamp && seen.i == want.i &&
             seen.q == want.q && seen.present == want.present && seen.level == want.level;
      compared++;
    end
    if (!same) begin
      fail(
          $sformatf(
          "channel %0d item mismatch\n  expected %s\n  seen     %s", seen.ch, show(want), show(seen)
          ));
      if (want.apply) in_flight[seen.ch] = 0;
    end
  endtask

  always @(posedge clk) begin
    vector_t seen;
    cycle++;
    in_taken <= rst_n && in_if.valid && in_if.ready;

    if (!rst_n) begin
      // The first edge of a reset may still show registered state.
      if (rst_seen && out_if.valid) fail("output valid during reset");
      if (rst_seen && in_if.ready) fail("input ready during reset");
      if (rst_seen && shadow_if.req) fail("shadow request during reset");
      rst_seen <= 1'b1;
      out_held <= 1'b0;
    end else begin
      rst_seen <= 1'b0;
      seen = out_item();
      if (overflow) fail("overflow asserted");
      if (out_held && (!out_if.valid || seen != out_last)) fail("output changed while stalled");
      if (out_if.valid && out_if.ready) check_output(seen);
      if (out_if.valid && !out_if.ready) stalled_cycles++;
      out_held <= out_if.valid && !out_if.ready;
      out_last <= seen;
    end
  end

  // SEQUENCE
  function automatic bit drained();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (expected[ch].size() != 0) return 1'b0;
    end
    return drive_index >= vectors.size();
  endfunction

  function automatic int pending();
    int count = 0;
    for (int ch = 0; ch < NUM_CH; ch++) count += expected[ch].size();
    return count;
  endfunction

  initial begin
    string        path;
    logic  [31:0] seed;
    int           reset_at;

    seed = $urandom();
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("reports=%d", max_reports)) max_reports = 20;
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/pwr_mixed/items.txt";
    rng_drive  = new(seed);
    rng_ready  = new(seed + 1);
    rng_shadow = new(seed + 2);
    read_vectors(path);
    $display("tb_pwr: seed %0d, %0d vector items from %s", seed, vectors.size(), path);

    ready_percent = 80;
    in_if.valid   = 1'b0;
    out_if.ready  = 1'b0;
    shadow_if.rvalid = 1'b0;
    reset_left    = 4;

    // reset in mid-traffic
    reset_at = rng_drive.range(vectors.size() / 4, vectors.size() / 2);
    while (drive_index < reset_at || (pending() < 3 && drive_index < reset_at + 200))
    @(posedge clk);
    $display("tb_pwr: reset at item %0d with %0d items in flight", drive_index, pending());
    reset_left = rng_drive.range(2, 6);

    // full run from the first cycle after reset
    while (reset_left != 0) @(posedge clk);
    while (!drained()) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (expected[ch].size() != 0) begin
        fail($sformatf("channel %0d: %0d items missing", ch, expected[ch].size()));
      end
    end

    $display(
        "tb_pwr: %0d samples and %0d markers compared, %0d shadow reads, %0d stalled cycles, %0d errors",
        compared, markers_compared, shadow_reads, stalled_cycles, errors);
    if (compared == 0 || markers_compared == 0) fail("nothing was compared");
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle >= MAX_CYCLES) begin
      $error(
          "watchdog: %0d items expected, driver at %0d of %0d, input valid %0b ready %0b, %0s %0d",
          pending(), drive_index, vectors.size(), in_if.valid, in_if.ready, "shadow reads open",
          shadow_pending.size());
      $fatal(1, "TEST FAILED");
    end
  end

endmodule

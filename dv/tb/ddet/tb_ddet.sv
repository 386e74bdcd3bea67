// Doppler and differential detector testbench against vectors from the bit-exact model.
module tb_ddet;
  import rdm_pkg::*;

  parameter int unsigned NUM_CH = 48;

  localparam int MAX_CYCLES = 1_500_000;
  localparam int DRAIN_CYCLES = 1_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  rdm_tim_ddet_if in_if ();
  rdm_ddet_frm_if out_if ();
  logic overflow;
  rdm_overflow_if overflow_flags ();

  assign overflow = overflow_flags.ddet_flag;

  rdm_ddet #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_if),
      .out     (out_if),
      .overflow(overflow_flags.ddet)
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
    logic [ISI_W-1:0]   xm_i;
    logic [ISI_W-1:0]   xm_q;
    logic [ISI_W-1:0]   xp_i;
    logic [ISI_W-1:0]   xp_q;
    logic               present;
    logic [LEVEL_W-1:0] level;
    logic               track;
    logic [SOFT_W-1:0]  soft_i;
    logic [SOFT_W-1:0]  soft_q;
    logic               soft_present;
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
    int      field [11];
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
        count = $sscanf(line, "A %d %d %d", ch, flush, stamp);
        if (count != 3) $fatal(1, "bad vector line: %s", line);
        item.apply = 1'b1;
        item.flush = flush[0];
      end else if (tag == "D") begin
        count = $sscanf(
            line,
            "D %d %d %d %d %d %d %d %d %d %d %d %d",
            ch,
            stamp,
            field[0],
            field[1],
            field[2],
            field[3],
            field[4],
            field[5],
            field[6],
            field[7],
            field[8],
            field[9]
        );
        if (count != 12) $fatal(1, "bad vector line: %s", line);
        item.xm_i         = field[0][ISI_W-1:0];
        item.xm_q         = field[1][ISI_W-1:0];
        item.xp_i         = field[2][ISI_W-1:0];
        item.xp_q         = field[3][ISI_W-1:0];
        item.present      = field[4][0];
        item.level        = field[5][LEVEL_W-1:0];
        item.track        = field[6][0];
        item.soft_i       = field[7][SOFT_W-1:0];
        item.soft_q       = field[8][SOFT_W-1:0];
        item.soft_present = field[9][0];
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

  vector_t expected[NUM_CH][$];

  int errors;
  int reports;
  int max_reports;
  int compared;
  int markers_compared;
  int saturated;
  int stalled_cycles;
  int back_to_back;
  int cycle;
  int drive_index;
  int gap_left;
  int reset_left;
  int ready_percent;
  int stall_left;
  int last_channel;

  function automatic void fail(string text);
    errors++;
    if (reports < max_reports) begin
      reports++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  function automatic void clear_state();
    for (int ch = 0; ch < NUM_CH; ch++) expected[ch].delete();
    drive_index  = 0;
    gap_left     = 0;
    last_channel = -1;
  endfunction

  // INPUT DRIVER
  bit in_taken;

  task automatic present_item(vector_t item);
    in_if.valid     = 1'b1;
    in_if.hdr.ch    = item.ch;
    in_if.hdr.kind  = item.apply ? KIND_APPLY : KIND_DATA;
    in_if.hdr.flush = item.flush;
    in_if.hdr.stamp = item.stamp;
    in_if.xm_i      = item.xm_i;
    in_if.xm_q      = item.xm_q;
    in_if.xp_i      = item.xp_i;
    in_if.xp_q      = item.xp_q;
    in_if.present   = item.present;
    in_if.level     = item.level;
    in_if.track     = item.track;

    // A marker carries no symbol, so its data fields are noise the unit must ignore.
    if (item.apply) begin
      in_if.xm_i    = 18'(rng_drive.next());
      in_if.xp_q    = 18'(rng_drive.next());
      in_if.present = rng_drive.chance(50);
      in_if.level   = 5'(rng_drive.next());
      in_if.track   = rng_drive.chance(50);
    end
  endtask

  task automatic drive_input();
    vector_t item;
    if (in_if.valid && in_taken) begin
      item = vectors[drive_index];
      expected[item.ch].push_back(item);
      if (!item.apply && int'(item.ch) == last_channel) back_to_back++;
      last_channel = item.apply ? -1 : int'(item.ch);
      drive_index++;
      in_if.valid = 1'b0;
      gap_left = rng_drive.chance(60) ? 0 : rng_drive.range(1, 150);
    end
    if (in_if.valid || drive_index >= vectors.size()) return;
    if (gap_left > 0) begin
      gap_left--;
      in_if.hdr  = item_hdr_t'(rng_drive.next());
      in_if.xm_q = 18'(rng_drive.next());
      in_if.xp_i = 18'(rng_drive.next());
      return;
    end
    present_item(vectors[drive_index]);
  endtask

  // OUTPUT READY
  task automatic drive_ready();
    if (stall_left > 0) begin
      stall_left--;
      out_if.ready = 1'b0;
    end else if (rng_ready.range(0, 999) < 2) begin
      stall_left   = rng_ready.range(50, 1500);
      out_if.ready = 1'b0;
    end else begin
      if (rng_ready.chance(1)) ready_percent = rng_ready.chance(50) ? 100 : rng_ready.range(10, 90);
      out_if.ready = rng_ready.chance(ready_percent);
    end
  endtask

  // Every testbench signal changes at the falling edge, so each handshake is settled at the rising one.
  always @(negedge clk) begin
    if (reset_left > 0) begin
      reset_left--;
      rst_n        = 1'b0;
      in_if.valid  = 1'b0;
      out_if.ready = 1'b0;
      clear_state();
    end else begin
      rst_n = 1'b1;
      drive_input();
      drive_ready();
    end
  end

  // MONITOR AND SCOREBOARD
  typedef struct packed {
    item_hdr_t         hdr;
    logic [SOFT_W-1:0] soft_i;
    logic [SOFT_W-1:0] soft_q;
    logic              present;
  } out_item_t;

  logic      rst_seen = 1'b0;
  logic      out_held;
  out_item_t out_last;

  function automatic string show_expected(vector_t item);
    logic signed [SOFT_W-1:0] soft_i;
    logic signed [SOFT_W-1:0] soft_q;
    soft_i = item.soft_i;
    soft_q = item.soft_q;
    if (item.apply)
      return $sformatf("APPLY ch %0d flush %0d stamp %0d", item.ch, item.flush, item.stamp);
    return $sformatf(
        "DATA ch %0d stamp %0d soft %0d %0d present %0d",
        item.ch,
        item.stamp,
        soft_i,
        soft_q,
        item.soft_present
    );
  endfunction

  function automatic string show_seen(out_item_t item);
    logic signed [SOFT_W-1:0] soft_i;
    logic signed [SOFT_W-1:0] soft_q;
    soft_i = item.soft_i;
    soft_q = item.soft_q;
    if (item.hdr.kind == KIND_APPLY) begin
      return $sformatf("APPLY ch %0d flush %0d stamp %0d", item.hdr.ch, item.hdr.flush,
                       item.hdr.stamp);
    end
    return $sformatf(
        "DATA ch %0d stamp %0d soft %0d %0d present %0d",
        item.hdr.ch,
        item.hdr.stamp,
        soft_i,
        soft_q,
        item.present
    );
  endfunction

  function automatic string show_input(vector_t item);
    logic signed [ISI_W-1:0] xm_i;
    logic signed [ISI_W-1:0] xm_q;
    logic signed [ISI_W-1:0] xp_i;
    logic signed [ISI_W-1:0] xp_q;
    xm_i = item.xm_i;
    xm_q = item.xm_q;
    xp_i = item.xp_i;
    xp_q = item.xp_q;
    return $sformatf(
        "x- %0d %0d x+ %0d %0d present %0d level %0d track %0d",
        xm_i,
        xm_q,
        xp_i,
        xp_q,
        item.present,
        item.level,
        item.track
    );
  endfunction

  task automatic check_output(out_item_t seen);
    vector_t want;
    bit      same;
    int      ch;
    ch = int'(seen.hdr.ch);
    if (ch >= NUM_CH || expected[ch].size() == 0) begin
      fail($sformatf("unexpected output %s", show_seen(seen)));
      return;
    end
    want = expected[ch].pop_front();
    if (want.apply) begin
      same = seen.hdr.kind == KIND_APPLY && seen.hdr.flush == want.flush && seen.hdr.stamp == want.stamp;
      markers_compared++;
    end else begin
      same = seen.hdr.kind == KIND_DATA && !seen.hdr.flush && seen.hdr.stamp == want.stamp &&
             seen.soft_i == want.soft_i && seen.soft_q == want.soft_q && seen.present == want.soft_present;
      if ($signed(want.soft_i) inside {-63, 63} || $signed(want.soft_q) inside {-63, 63})
        saturated++;
      compared++;
    end
    if (!same) begin
      fail($sformatf(
           "channel %0d item mismatch\n  input    %s\n  expected %s\n  seen     %s",
           ch,
           show_input(
               want
           ),
           show_expected(
               want
           ),
           show_seen(
               seen
           )
           ));
    end
  endtask

  always @(posedge clk) begin
    out_item_t seen;
    cycle++;
    in_taken <= rst_n && in_if.valid && in_if.ready;

    if (!rst_n) begin
      // The first edge of a reset may still show registered state.
      if (rst_seen && out_if.valid) fail("output valid during reset");
      if (rst_seen && in_if.ready) fail("input ready during reset");
      rst_seen <= 1'b1;
      out_held <= 1'b0;
    end else begin
      rst_seen <= 1'b0;
      seen.hdr     = out_if.hdr;
      seen.soft_i  = out_if.soft_i;
      seen.soft_q  = out_if.soft_q;
      seen.present = out_if.present;
      if (overflow) fail("overflow asserted");
      if (out_held && (!out_if.valid || seen != out_last)) fail("output changed while stalled");
      if (out_if.valid && out_if.ready) check_output(seen);
      if (out_if.valid && !out_if.ready) stalled_cycles++;
      out_held <= out_if.valid && !out_if.ready;
      out_last <= seen;
    end
  end

  // SEQUENCE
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
    if (!$value$plusargs("vectors=%s", path)) path = "dv/tests/cases/ddet_mixed/items.txt";
    rng_drive = new(seed);
    rng_ready = new(seed + 1);
    read_vectors(path);
    $display("tb_ddet: seed %0d, %0d vector items from %s", seed, vectors.size(), path);

    ready_percent = 80;
    in_if.valid   = 1'b0;
    out_if.ready  = 1'b0;
    reset_left    = 4;

    // reset in mid-traffic
    reset_at = rng_drive.range(vectors.size() / 5, vectors.size() / 3);
    while (drive_index < reset_at || (pending() < 3 && drive_index < reset_at + 200))
    @(posedge clk);
    $display("tb_ddet: reset at item %0d with %0d items in flight", drive_index, pending());
    reset_left = rng_drive.range(2, 6);

    // full run from the first cycle after reset
    while (reset_left != 0) @(posedge clk);
    while (drive_index < vectors.size() || pending() != 0) @(posedge clk);
    repeat (DRAIN_CYCLES) @(posedge clk);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (expected[ch].size() != 0) begin
        fail($sformatf("channel %0d: %0d items missing", ch, expected[ch].size()));
      end
    end

    $display("tb_ddet: %0d symbols (%0d saturated) and %0d markers compared, %0d back-to-back",
             compared, saturated, markers_compared, back_to_back);
    $display("tb_ddet: %0d stalled cycles, %0d errors", stalled_cycles, errors);
    if (compared == 0 || markers_compared == 0) fail("nothing was compared");
    if (errors != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle >= MAX_CYCLES) begin
      $error("watchdog: %0d items still expected, driver at %0d of %0d, input valid %0b ready %0b",
             pending(), drive_index, vectors.size(), in_if.valid, in_if.ready);
      $fatal(1, "TEST FAILED");
    end
  end

endmodule

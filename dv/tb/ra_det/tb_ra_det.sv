// Detector testbench: frames from the case files, candidates against the bit-exact model.
module tb_ra_det;
  import rdm_ra_pkg::*;

  localparam int TIMEOUT_MARGIN = 64;
  localparam int LINE_MAX = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  rdm_ra_visit_if visit ();
  rdm_ra_fs_if fs ();

  rdm_ra_det u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .visit(visit),
      .fs   (fs)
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

  tb_rng rng;
  tb_rng rng_store;

  // FRAME STORE
  // Words past the frame keep random contents, and the port answers them with zero as the store
  // does, so any read outside the frame that reached the result would show.
  logic [FS_WORD_W-1:0] store[FS_DEPTH];
  int frame_size;
  logic [FS_WORD_W-1:0] read_pipe[FS_RD_LAT];
  logic read_valid[FS_RD_LAT];
  int reads_outside;
  int reads_total;

  always @(posedge clk) begin
    logic [FS_WORD_W-1:0] word;
    word = FS_WORD_W'(rng_store.next());
    if (fs.rd_en) begin
      reads_total++;
      if (fs.rd_addr < 0 || int'(fs.rd_addr) >= frame_size) begin
        reads_outside++;
        word = '0;
      end else begin
        word = store[int'(fs.rd_addr)];
      end
    end
    read_pipe[0]  <= word;
    read_valid[0] <= fs.rd_en;
    for (int k = 1; k < FS_RD_LAT; k++) begin
      read_pipe[k]  <= read_pipe[k-1];
      read_valid[k] <= read_valid[k-1];
    end
  end

  assign fs.rd_data = read_pipe[FS_RD_LAT-1];

  property p_no_write;
    @(posedge clk) disable iff (!rst_n) !fs.wr_en;
  endproperty
  assert property (p_no_write);

  // CASE FILES
  typedef struct {
    int          slot;
    int          guard;
    int          sync_len;
    int          threshold;
    logic [63:0] sync;
    int          truth_pos[$];
    int          truth_freq[$];
    int          pos_tol;
    int          freq_tol;
    int          expect_count;    // -1 without model values
    cand_t       expect_cand[$];
  } visit_t;

  int num_slots;
  int slot_len;
  visit_t visits[$];

  function automatic void read_case(string path);
    int fd;
    int count;
    string line;
    string word;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open case %s", path);
    visits.delete();
    while ($fgets(
        line, fd
    )) begin
      if (line.len() == 0 || line[0] == "#") continue;
      count = $sscanf(line, "%s", word);
      if (word == "frame") begin
        count = $sscanf(line, "frame %d %d %d", num_slots, slot_len, frame_size);
        if (count != 3 || frame_size > int'(FS_DEPTH)) $fatal(1, "bad frame line: %s", line);
        for (int n = 0; n < int'(FS_DEPTH); n++) store[n] = FS_WORD_W'(rng.next());
        for (int n = 0; n < frame_size; n++) begin
          int i;
          int q;
          if (!$fgets(line, fd) || $sscanf(line, "%d %d", i, q) != 2) $fatal(1, "short frame");
          store[n] = {FS_W'(q), FS_W'(i)};
        end
      end else if (word == "visit") begin
        visit_t v;
        count =
            $sscanf(line, "visit %d %d %d %d %h", v.slot, v.guard, v.sync_len, v.threshold, v.sync);
        if (count != 5) $fatal(1, "bad visit line: %s", line);
        void'($fgets(line, fd));
        if ($sscanf(line, "truth %d %d %d", count, v.pos_tol, v.freq_tol) != 3)
          $fatal(1, "bad truth line: %s", line);
        for (int k = 0; k < count; k++) begin
          int pos;
          int freq;
          void'($fgets(line, fd));
          void'($sscanf(line, "%d %d", pos, freq));
          v.truth_pos.push_back(pos);
          v.truth_freq.push_back(freq);
        end
        void'($fgets(line, fd));
        if ($sscanf(line, "expect %d", v.expect_count) != 1) $fatal(1, "bad expect line: %s", line);
        for (int k = 0; k < v.expect_count; k++) begin
          cand_t c;
          int pos;
          int freq;
          int metric;
          void'($fgets(line, fd));
          void'($sscanf(line, "%d %d %d", pos, freq, metric));
          c.pos    = POS_W'(pos);
          c.freq   = FREQ_W'(freq);
          c.metric = METRIC_W'(metric);
          v.expect_cand.push_back(c);
        end
        visits.push_back(v);
      end else if (word == "end") begin
        break;
      end else begin
        $fatal(1, "bad case line: %s", line);
      end
    end
    $fclose(fd);
  endfunction

  // SCOREBOARD
  int errors;
  int checked;
  int unchecked;
  int worst_cycles;
  int worst_budget;

  task automatic fail(string text);
    errors++;
    $error("%s", text);
  endtask

  function automatic int freq_of(cand_t c);
    return int'($signed(c.freq));
  endfunction

  function automatic int distance(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  task automatic check_visit(string name, visit_t v);
    int count;
    count = int'(visit.count);
    if (count > CAND_MAX) fail($sformatf("%s slot %0d: count %0d", name, v.slot, count));

    // Truth, strongest burst first
    if (v.truth_pos.size() == 0 && count != 0)
      fail($sformatf("%s slot %0d: %0d candidates without a burst", name, v.slot, count));
    for (int k = 0; k < v.truth_pos.size(); k++) begin
      if (k >= count) begin
        fail($sformatf("%s slot %0d: burst %0d not found", name, v.slot, k));
      end else if (distance(
              int'(visit.cand[k].pos), v.truth_pos[k]
          ) > v.pos_tol || distance(
              int'(visit.cand[k].freq), v.truth_freq[k]
          ) > v.freq_tol) begin
        fail($sformatf(
             "%s slot %0d: candidate %0d at %0d, %0d, burst at %0d, %0d",
             name,
             v.slot,
             k,
             visit.cand[k].pos,
             visit.cand[k].freq,
             v.truth_pos[k],
             v.truth_freq[k]
             ));
      end
    end

    // Model values, bit for bit
    if (v.expect_count < 0) begin
      unchecked++;
      return;
    end
    checked++;
    if (count != v.expect_count)
      fail($sformatf("%s slot %0d: count %0d, expected %0d", name, v.slot, count, v.expect_count));
    for (int k = 0; k < CAND_MAX; k++) begin
      cand_t want;
      want = (k < v.expect_count) ? v.expect_cand[k] : '0;
      if (visit.cand[k] !== want)
        fail($sformatf(
             "%s slot %0d: cand %0d pos %0d freq %0d metric %0d, expected %0d %0d %0d",
             name,
             v.slot,
             k,
             visit.cand[k].pos,
             $signed(
                 visit.cand[k].freq
             ),
             visit.cand[k].metric,
             want.pos,
             $signed(
                 want.freq
             ),
             want.metric
             ));
    end
  endtask

  // DRIVER
  // Every testbench signal changes at the falling edge, so each handshake is settled at the rising one.
  function automatic ra_cfg_t config_of(visit_t v);
    ra_cfg_t cfg;
    cfg = ra_cfg_t'({
      rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next()
    });
    cfg.num_slots = NS_W'(num_slots);
    cfg.slot_len = LS_W'(slot_len);
    cfg.guard = G_W'(v.guard);
    cfg.sync_len = RA_SYNC_LEN_W'(v.sync_len);
    cfg.det_thr = 8'(v.threshold);
    cfg.sync = v.sync;
    return cfg;
  endfunction

  task automatic idle_inputs();
    visit.valid = 1'b0;
    visit.car = CAR_W'(rng.next());
    visit.slot = SLOT_W'(rng.next());
    visit.cfg = ra_cfg_t'({
      rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next()
    });
  endtask

  // A reset after reset_at cycles cuts the visit short, and the visit is offered again gap cycles
  // after the reset ends.
  int visit_cycles;

  task automatic run_visit(string name, visit_t v, int reset_at, int gap);
    int cycles;
    int budget;
    budget = T_DET_PER_LS * slot_len + T_DET_BASE;
    visit.valid = 1'b1;
    visit.slot = SLOT_W'(v.slot);
    visit.cfg = config_of(v);
    visit.car = CAR_W'(rng.next());
    // ready is a register, so its value here is what the next rising edge sees.
    while (!(visit.ready && rst_n)) @(negedge clk);
    @(negedge clk);
    idle_inputs();
    cycles = 1;
    while (!visit.done) begin
      if (cycles == reset_at) begin
        $display("%s slot %0d: reset after %0d cycles", name, v.slot, cycles);
        rst_n = 1'b0;
        repeat (rng.range(1, 4)) @(negedge clk);
        rst_n = 1'b1;
        repeat (gap) @(negedge clk);
        run_visit(name, v, -1, 0);
        return;
      end
      if (cycles > budget + TIMEOUT_MARGIN) $fatal(1, "%s slot %0d: no done", name, v.slot);
      @(negedge clk);
      cycles++;
    end
    if (cycles > budget)
      fail($sformatf("%s slot %0d: %0d cycles, budget %0d", name, v.slot, cycles, budget));
    $display("%s slot %0d: %0d candidates in %0d cycles", name, v.slot, visit.count, cycles);
    visit_cycles = cycles;
    if (cycles > worst_cycles) begin
      worst_cycles = cycles;
      worst_budget = budget;
    end
    check_visit(name, v);
    repeat (rng.range(0, 6)) @(negedge clk);
  endtask

  // MAIN
  initial begin
    string dir;
    string only;
    bit sweep;
    string names[$];
    int seed;
    int fd;
    int reset_visit;
    int visit_number;
    string line;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases/ra_det";
    rng = new(seed);
    rng_store = new(seed + 1000);
    idle_inputs();
    frame_size = 0;

    // A sweep run names its case with +sweep= and ignores +case=.
    sweep = $value$plusargs("sweep=%s", only);
    if (sweep || $value$plusargs("case=%s", only)) begin
      names.push_back(only);
      reset_visit = -1;
    end else begin
      fd = $fopen({dir, "/cases.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/cases.txt", dir);
      while ($fgets(
          line, fd
      )) begin
        string name;
        if ($sscanf(line, "%s", name) == 1) names.push_back(name);
      end
      $fclose(fd);
      reset_visit = rng.range(0, 7);
    end

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    visit_number = 0;
    foreach (names[n]) begin
      read_case({dir, "/", names[n], ".txt"});
      foreach (visits[k]) begin
        // The seeded runs offer the visit again in the first cycle after their reset.
        run_visit(names[n], visits[k], (visit_number == reset_visit) ? rng.range(2, 400) : -1, 0);
        visit_number++;

        // RESET SWEEP
        // A reset after every cycle of the visit, with a wait of 0 to 7 cycles before the visit
        // is offered again, so that whatever the reset leaves in flight has time to show.
        if (sweep) begin
          int length;
          length = visit_cycles;
          for (int at = 1; at < length; at++) begin
            run_visit(names[n], visits[k], at, at % 8);
            visit_number++;
          end
        end
      end
    end

    $display("visits %0d, %0d against the model, worst case %0d cycles against a budget of %0d",
             visit_number, checked, worst_cycles, worst_budget);
    $display("reads %0d, %0d outside the frame", reads_total, reads_outside);
    if (unchecked > 0)
      fail($sformatf("%0d visits have no expected values from the model", unchecked));
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

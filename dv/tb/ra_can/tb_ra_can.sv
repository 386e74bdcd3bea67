// Canceller testbench against cases from the bit-exact model.
module tb_ra_can;
  import rdm_ra_pkg::*;

  localparam int unsigned CFG_W = $bits(ra_cfg_t);
  localparam int unsigned CAND_W = $bits(cand_t);
  localparam int MAX_CASES = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [CAR_W-1:0] car;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  rdm_ra_can_if cmd_if ();
  rdm_ra_fs_if fs_if ();
  rdm_ra_evt_if evt_if ();

  rdm_ra_can u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .car  (car),
      .cmd  (cmd_if.can),
      .fs   (fs_if.user),
      .evt  (evt_if.can)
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
  endclass

  tb_rng rng;

  // FRAME STORE
  // Reads outside the frame give zero, and the data of a cycle without a read is noise, so that
  // the canceller must not use it.
  logic [FS_WORD_W-1:0] mem              [FS_DEPTH];
  logic [FS_WORD_W-1:0] outside          [FS_DEPTH];
  logic [  FS_ADDR_W:0] frame_len;
  logic [FS_WORD_W-1:0] read_stage;
  logic [FS_WORD_W-1:0] read_data;
  int                   errors;
  int                   reports;
  int                   cycle = 0;
  int                   cancel_count = 0;
  int                   sat_count = 0;
  int                   cancel_base;
  int                   sat_base;

  function automatic void fail(string text);
    errors++;
    if (reports < 20) begin
      reports++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // A plain process, because the tasks that load a case write the same store.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (fs_if.rd_en) begin
      if (fs_if.rd_addr < 0 || fs_if.rd_addr >= $signed({1'b0, frame_len})) read_stage <= '0;
      else read_stage <= mem[fs_if.rd_addr[FS_ADDR_W-1:0]];
    end else begin
      read_stage <= FS_WORD_W'(rng.next());
    end
    read_data <= read_stage;
    if (rst_n && fs_if.wr_en) begin
      if ({1'b0, fs_if.wr_addr} >= frame_len)
        fail($sformatf("write at %0d outside the frame of %0d", fs_if.wr_addr, frame_len));
      else mem[fs_if.wr_addr] <= fs_if.wr_data;
    end
    if (rst_n && evt_if.cancel_valid) begin
      cancel_count <= cancel_count + 1;
      if (evt_if.cancel_car != car) fail("cancel event with the wrong carrier");
    end
    if (rst_n && evt_if.sub_sat_valid) begin
      sat_count <= sat_count + 1;
      if (evt_if.sub_sat_car != car) fail("saturation event with the wrong carrier");
    end
  end

  assign fs_if.rd_data = read_data;

  // CASE FILES
  string                 case_names       [MAX_CASES];
  int                    case_count;
  logic  [FS_WORD_W-1:0] expected_bank    [ FS_DEPTH];
  logic  [    CFG_W-1:0] case_cfg;
  logic  [   SLOT_W-1:0] case_slot;
  logic                  case_twin_valid;
  logic  [   SLOT_W-1:0] case_twin_slot;
  logic  [   CAND_W-1:0] case_cand;
  logic  [PAYLOAD_W-1:0] case_bits;
  logic  [   CAND_W-1:0] expected_refined;
  int                    expected_flags   [        4];
  int                    expected_cancels;
  int                    expected_sats;
  int                    bank_samples;

  function automatic int read_bank(string path, bit into_store);
    int    fd;
    int    count;
    int    i_value;
    int    q_value;
    int    index;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    index = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      count = $sscanf(line, "%d %d", i_value, q_value);
      if (count != 2) $fatal(1, "bad sample line in %s: %s", path, line);
      if (into_store) mem[index] = {q_value[FS_W-1:0], i_value[FS_W-1:0]};
      else expected_bank[index] = {q_value[FS_W-1:0], i_value[FS_W-1:0]};
      index++;
    end
    $fclose(fd);
    return index;
  endfunction

  function automatic string data_line(string path);
    int    fd;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() >= 2 && line[0] != "#") begin
        $fclose(fd);
        return line;
      end
    end
    $fatal(1, "no data in %s", path);
    return "";
  endfunction

  function automatic void load_case(string dir);
    int twin_valid;
    int count;
    bank_samples = read_bank({dir, "/bank_in.txt"}, 1'b1);
    void'(read_bank({dir, "/bank_out.txt"}, 1'b0));
    count = $sscanf(
        data_line(
            {dir, "/command.txt"}
        ),
        "%h %h %h %h %h",
        case_cfg,
        case_slot,
        twin_valid,
        case_twin_slot,
        case_cand
    );
    if (count != 5) $fatal(1, "bad command in %s", dir);
    case_twin_valid = twin_valid[0];
    count = $sscanf(data_line({dir, "/bits.txt"}), "%h", case_bits);
    if (count != 1) $fatal(1, "bad bits in %s", dir);
    count = $sscanf(
        data_line(
            {dir, "/result.txt"}
        ),
        "%h %d %d %d %d %d %d",
        expected_refined,
        expected_flags[0],
        expected_flags[1],
        expected_flags[2],
        expected_flags[3],
        expected_cancels,
        expected_sats
    );
    if (count != 7) $fatal(1, "bad result in %s", dir);

    // Random content beyond the frame must survive the command unchanged.
    frame_len = (FS_ADDR_W + 1)'(bank_samples);
    for (int n = bank_samples; n < FS_DEPTH; n++) begin
      mem[n]     = FS_WORD_W'(rng.next());
      outside[n] = mem[n];
    end
  endfunction

  // COMMAND DRIVER
  int worst_cycles;
  int budget;

  task automatic idle_command();
    cmd_if.valid      = 1'b0;
    cmd_if.slot       = SLOT_W'(rng.next());
    cmd_if.twin_valid = rng.next() % 2 == 0;
    cmd_if.twin_slot  = SLOT_W'(rng.next());
    cmd_if.cand       = CAND_W'({rng.next(), rng.next()});
  endtask

  task automatic present_command();
    ra_cfg_t cfg;
    cfg               = ra_cfg_t'(case_cfg);
    cmd_if.valid      = 1'b1;
    cmd_if.slot       = case_slot;
    cmd_if.twin_valid = case_twin_valid;
    cmd_if.twin_slot  = case_twin_slot;
    cmd_if.cand       = cand_t'(case_cand);
    cmd_if.cfg        = cfg;
    cmd_if.bits       = case_bits;
  endtask

  // Runs one command to its done, or stops after reset_after cycles with a reset when it is set.
  task automatic run_command(string name, int reset_after);
    int waited;
    int start_cycle;
    ra_cfg_t cfg;
    cfg = ra_cfg_t'(case_cfg);
    budget = T_CAN_PER_LS * int'(cfg.slot_len) + T_CAN_BASE;
    // Inputs change one step after an edge and outputs are sampled at the falling edge.
    @(negedge clk);
    present_command();
    // A canceller that hangs leaves every later command waiting, so the run stops here.
    waited = 0;
    while (!cmd_if.ready) begin
      @(negedge clk);
      waited++;
      if (waited > budget) $fatal(1, "%s: not ready after %0d cycles", name, waited);
    end
    @(posedge clk);
    start_cycle = cycle;
    #1 idle_command();
    cmd_if.cfg = cfg;
    cmd_if.bits = case_bits;
    waited = 0;
    @(negedge clk);
    while (!cmd_if.done) begin
      @(negedge clk);
      waited++;
      if (reset_after > 0 && waited == reset_after) begin
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
        if (!cmd_if.ready) fail($sformatf("%s: not ready after a reset", name));
        return;
      end
      if (waited > 4 * budget) $fatal(1, "%s: no done after %0d cycles", name, waited);
    end
    if (cycle - start_cycle > worst_cycles) worst_cycles = cycle - start_cycle;
    if (cycle - start_cycle > budget)
      fail($sformatf("%s: %0d cycles against the budget of %0d", name, cycle - start_cycle, budget
           ));
  endtask

  // CHECKS
  typedef struct packed {
    logic signed [FS_W-1:0] q;
    logic signed [FS_W-1:0] i;
  } sample_t;

  task automatic check_case(string name);
    cand_t   expected;
    cand_t   seen;
    sample_t seen_sample;
    sample_t expected_sample;
    int    flags[4];
    expected = cand_t'(expected_refined);
    seen     = cmd_if.refined;
    flags[0] = int'(cmd_if.touch_prev);
    flags[1] = int'(cmd_if.touch_next);
    flags[2] = int'(cmd_if.twin_touch_prev);
    flags[3] = int'(cmd_if.twin_touch_next);
    if (seen !== expected)
      fail($sformatf(
           "%s: refined pos %0d freq %0d metric %0d, model pos %0d freq %0d metric %0d",
           name,
           seen.pos,
           seen.freq,
           seen.metric,
           expected.pos,
           expected.freq,
           expected.metric
           ));
    for (int i = 0; i < 4; i++)
      if (flags[i] != expected_flags[i])
        fail($sformatf("%s: touch flag %0d is %0d, model %0d", name, i, flags[i], expected_flags[i]
             ));
    repeat (2) @(posedge clk);
    if (cancel_count - cancel_base != expected_cancels)
      fail($sformatf(
           "%s: %0d cancel events, model %0d", name, cancel_count - cancel_base, expected_cancels));
    if (sat_count - sat_base != expected_sats)
      fail($sformatf(
           "%s: %0d saturated samples, model %0d", name, sat_count - sat_base, expected_sats));
    for (int n = 0; n < bank_samples; n++) begin
      if (mem[n] !== expected_bank[n]) begin
        seen_sample     = mem[n];
        expected_sample = expected_bank[n];
        fail($sformatf(
             "%s: sample %0d is (%0d, %0d), model (%0d, %0d)",
             name,
             n,
             seen_sample.i,
             seen_sample.q,
             expected_sample.i,
             expected_sample.q
             ));
      end
    end
    for (int n = bank_samples; n < FS_DEPTH; n++)
      if (mem[n] !== outside[n])
        fail($sformatf("%s: sample %0d beyond the frame changed", name, n));
  endtask

  // SEQUENCE
  initial begin
    string dir;
    string list;
    string name;
    int    seed;
    int    fd;
    int    runs;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", dir)) dir = "dv/tests/cases/ra_can";
    rng = new(32'(seed));
    errors = 0;
    reports = 0;
    worst_cycles = 0;
    runs = 0;
    car = CAR_W'(seed);
    idle_command();
    cmd_if.cfg  = '0;
    cmd_if.bits = '0;

    case_count = 0;
    if ($value$plusargs("case=%s", name)) begin
      case_names[0] = name;
      case_count = 1;
    end else begin
      fd = $fopen({dir, "/cases.txt"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/cases.txt", dir);
      while ($fgets(
          list, fd
      ) > 0 && case_count < MAX_CASES) begin
        if ($sscanf(list, "%s", name) == 1) begin
          case_names[case_count] = name;
          case_count++;
        end
      end
      $fclose(fd);
    end
    if (case_count == 0) $fatal(1, "no cases");

    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int c = 0; c < case_count; c++) begin
      // A reset in mid-command first on every other seed, then the whole case from its start.
      if (seed % 2 == 0) begin
        load_case({dir, "/", case_names[c]});
        run_command(case_names[c], rng.range(10, 3000));
      end
      load_case({dir, "/", case_names[c]});
      repeat (rng.range(0, 20)) @(posedge clk);
      cancel_base = cancel_count;
      sat_base    = sat_count;
      run_command(case_names[c], 0);
      check_case(case_names[c]);
      runs++;
    end

    $display("%0d cases, worst case %0d cycles", runs, worst_cycles);
    if (errors != 0 || runs != case_count) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule

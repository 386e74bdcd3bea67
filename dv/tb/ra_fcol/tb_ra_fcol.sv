// Frame collector testbench: items, marks, control and sequencer against the reference model.
module tb_ra_fcol #(
    parameter int NUM_CAR = 4
);
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import tb_ra_fcol_pkg::*;

  localparam int DROP_LATENCY_MAX = 3 * NUM_CAR + 2;

  localparam int RUN_LIMIT = 4_000_000;  // cycles of one wait before the bench gives up
  localparam int DRAIN_CYCLES = 64;
  localparam int GRID = 8;  // largest item step in input samples
  localparam int LAG_LIMIT = 24_000;  // samples an item may trail the count, under 2^15

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  rdm_chan_pwr_if in_if ();
  rdm_ra_mark_if mark_if ();
  rdm_ra_cfg_if #(.NUM_CAR(NUM_CAR)) cfg_if ();
  rdm_ra_wr_if wr_if ();
  rdm_ra_frame_if #(.NUM_CAR(NUM_CAR)) frame_if ();
  rdm_ra_evt_if evt_if ();

  rdm_ra_fcol #(
      .NUM_CAR(NUM_CAR)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_if.sink),
      .mark (mark_if.fcol),
      .cfg  (cfg_if.fcol),
      .wr   (wr_if.fcol),
      .frame(frame_if.fcol),
      .evt  (evt_if.fcol)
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

    function bit chance_ppm(int ppm);
      return int'(next() % 1_000_000) < ppm;
    endfunction
  endclass

  tb_rng rng;
  fcol_model #(NUM_CAR) model;
  longint cycle = 0;
  int errors = 0;
  int reports = 0;
  string case_name;

  function automatic void fail(string text);
    errors++;
    if (reports < 30) begin
      reports++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // STIMULUS STATE
  logic [COUNT_W-1:0] sample_count;
  logic [COUNT_W-1:0] next_item[NUM_CAR];
  int step[NUM_CAR];
  bit stream_on[NUM_CAR];
  int gap_min;
  int gap_max;
  int gap_target;
  int since_item;
  int sample_percent;
  int lag_max;
  int apply_percent;
  int data_mode;
  bit marks_on;
  logic [COUNT_W-1:0] next_mark;
  logic [COUNT_W-1:0] grid_base;
  int mark_period;
  int flush_ppm;
  int retune_ppm;
  int commit_ppm;
  ra_cfg_t active[NUM_CAR];
  ra_cfg_t pending_set[NUM_CAR];
  bit pending[NUM_CAR];
  bit col_prev[NUM_CAR];
  int quiet_after_reset;
  bit force_mark;

  // Random sets: the largest product of N_S and L_S, and offsets in item steps
  int geometry_max;
  int offset_max;

  // Directed triggers, armed by a case and taken by the driver
  bit arm_flush_last        [NUM_CAR];
  bit arm_flush_first       [NUM_CAR];
  bit arm_retune_first      [NUM_CAR];
  int arm_flush_at          [NUM_CAR];  // address reached in collection, -1 off
  bit arm_release_at_start  [NUM_CAR];
  bit arm_release_before    [NUM_CAR];
  bit arm_mark_at_start     [NUM_CAR];
  int hits_release_at_start;
  int hits_release_before;
  int hits_mark_at_start;
  int hits_flush_last;
  int hits_flush_first;
  int hits_retune_first;
  int hits_flush_mid;
  int flushes_idle;
  int commits;
  int resets;

  // SEQUENCER SIDE
  typedef struct packed {
    logic        bank;
    logic [63:0] due;
  } hold_t;

  hold_t holding              [NUM_CAR] [$];
  bit    seq_holds            [NUM_CAR] [2];
  bit    seq_paused           [NUM_CAR];
  int    hold_min;
  int    hold_max;
  int    newest_first_percent;
  int    releases;
  int    releases_newest;

  // MONITOR
  // Samples every port at the rising edge, checks the outputs of the cycle against the model and
  // then steps the model with the inputs of the cycle.
  function automatic string cfg_text(ra_cfg_t value);
    return $sformatf("%047h", value);
  endfunction

  function automatic void check_outputs();
    write_t    want;
    handover_t hand;
    drop_t     head;
    int        c;

    if (rst_n === 1'b1 && in_if.ready !== model.ready_now())
      fail($sformatf("in.ready %b, expected %b", in_if.ready, model.ready_now()));

    for (int k = 0; k < NUM_CAR; k++)
    if (cfg_if.collecting[k] !== model.collecting_now(k))
      fail($sformatf(
           "collecting[%0d] %b, expected %b", k, cfg_if.collecting[k], model.collecting_now(k)));

    // Frame flag and the stamp of the last stored sample, which has no reset value to check
    for (int k = 0; k < NUM_CAR; k++) begin
      if (cfg_if.in_collection[k] !== model.in_frame[k])
        fail($sformatf(
             "in_collection[%0d] %b, expected %b", k, cfg_if.in_collection[k], model.in_frame[k]));
      if (model.stored_since_reset[k] && cfg_if.last_stamp[k] !== model.last_stamp[k])
        fail($sformatf(
             "last_stamp[%0d] %08h, expected %08h", k, cfg_if.last_stamp[k], model.last_stamp[k]));
    end

    // Store writes
    want = model.write_pipe[0];
    if (wr_if.valid !== want.valid) begin
      fail($sformatf(
           "wr.valid %b, expected %b (car %0d bank %0d addr %0d)",
           wr_if.valid,
           want.valid,
           want.car,
           want.bank,
           want.addr
           ));
    end else if (want.valid) begin
      if (wr_if.car !== want.car || wr_if.bank !== want.bank || wr_if.addr !== want.addr ||
          wr_if.data !== want.data)
        fail($sformatf(
             "write car %0d bank %0d addr %0d data %06h, expected car %0d bank %0d addr %0d data %06h",
             wr_if.car,
             wr_if.bank,
             wr_if.addr,
             wr_if.data,
             want.car,
             want.bank,
             want.addr,
             want.data
             ));
    end
    if (evt_if.store_sat_valid !== (want.valid && want.sat))
      fail($sformatf(
           "store_sat_valid %b, expected %b", evt_if.store_sat_valid, want.valid && want.sat));
    else if (evt_if.store_sat_valid && evt_if.store_sat_car !== want.car)
      fail($sformatf("store_sat_car %0d, expected %0d", evt_if.store_sat_car, want.car));

    // Hand-over
    for (int k = 0; k < NUM_CAR; k++) begin
      hand = model.done_pipe[0][k];
      if (frame_if.done[k] !== hand.valid) begin
        fail($sformatf("done[%0d] %b, expected %b", k, frame_if.done[k], hand.valid));
      end else if (hand.valid) begin
        if (frame_if.done_bank[k] !== hand.bank || frame_if.done_number[k] !== hand.number)
          fail($sformatf(
               "carrier %0d hand-over bank %0d number %0d, expected bank %0d number %0d",
               k,
               frame_if.done_bank[k],
               frame_if.done_number[k],
               hand.bank,
               hand.number
               ));
        if (frame_if.done_cfg[k] !== hand.cfg)
          fail($sformatf(
               "carrier %0d hand-over snapshot %s, expected %s",
               k,
               cfg_text(
                   frame_if.done_cfg[k]
               ),
               cfg_text(
                   hand.cfg
               )
               ));
      end
    end

    // Drop events, in frame order per carrier and within their latency
    if (evt_if.drop_valid === 1'b1) begin
      c = int'(evt_if.drop_car);
      if (c >= NUM_CAR || model.drops[c].size() == 0 || longint'(model.drops[c][0].decided) >= cycle)
      begin
        fail($sformatf(
             "drop event carrier %0d status %s number %0d not expected",
             c,
             evt_if.drop_status.name(),
             evt_if.drop_number
             ));
      end else begin
        head = model.drops[c].pop_front();
        if (evt_if.drop_status !== head.status || evt_if.drop_number !== head.number)
          fail($sformatf(
               "drop event carrier %0d status %s number %0d, expected %s number %0d",
               c,
               evt_if.drop_status.name(),
               evt_if.drop_number,
               head.status.name(),
               head.number
               ));
        if (cycle - longint'(head.cause) < DROP_LATENCY_MIN)
          fail($sformatf("drop event carrier %0d after %0d cycles", c, cycle - longint'(head.cause)
               ));
      end
    end else if (evt_if.drop_valid !== 1'b0) begin
      fail("drop_valid unknown");
    end
    for (int k = 0; k < NUM_CAR; k++)
    if (model.drops[k].size() > 0 && cycle - longint'(model.drops[k][0].cause) > DROP_LATENCY_MAX)
      begin
      head = model.drops[k].pop_front();
      fail($sformatf(
           "carrier %0d: no drop event %s number %0d within %0d cycles",
           k,
           head.status.name(),
           head.number,
           DROP_LATENCY_MAX
           ));
    end
  endfunction

  // Bank ownership as the sequencer sees it, apart from the model
  function automatic void track_banks();
    if (rst_n !== 1'b1) begin
      for (int k = 0; k < NUM_CAR; k++) begin
        seq_holds[k][0] = 1'b0;
        seq_holds[k][1] = 1'b0;
        holding[k].delete();
      end
      return;
    end
    if (wr_if.valid === 1'b1 && int'(wr_if.car) < NUM_CAR && seq_holds[wr_if.car][wr_if.bank])
      fail($sformatf(
           "write to carrier %0d bank %0d, which the sequencer holds", wr_if.car, wr_if.bank));
    for (int k = 0; k < NUM_CAR; k++) begin
      if (frame_if.done[k] === 1'b1) begin
        if (seq_holds[k][frame_if.done_bank[k]])
          fail($sformatf(
               "carrier %0d bank %0d handed over while the sequencer holds it",
               k,
               frame_if.done_bank[k]
               ));
        seq_holds[k][frame_if.done_bank[k]] = 1'b1;
        holding[k].push_back('{bank: frame_if.done_bank[k],
                             due: 64'(cycle + 1 + rng.range(hold_min, hold_max))});
      end
      if (frame_if.release_bank[k]) seq_holds[k][frame_if.release_which[k]] = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    model.rst_n = rst_n;
    model.in_valid = in_if.valid;
    model.in_hdr = in_if.hdr;
    model.in_i = in_if.i;
    model.in_q = in_if.q;
    model.mark_valid = mark_if.valid;
    model.mark_stamp = mark_if.stamp;
    model.mark_count = mark_if.count;
    for (int k = 0; k < NUM_CAR; k++) model.cfg[k] = cfg_if.cfg[k];
    model.retune = cfg_if.retune;
    model.flush = cfg_if.flush;
    model.release_bank = frame_if.release_bank;
    model.release_which = frame_if.release_which;

    if (model.reset_seen) begin
      check_outputs();
      track_banks();
    end
    for (int k = 0; k < NUM_CAR; k++) col_prev[k] = cfg_if.collecting[k];
    model.advance(cycle);
    cycle++;
  end

  // DRIVER
  // Every input changes at the falling edge. Fields without meaning in a cycle carry noise.
  function automatic ra_cfg_t make_cfg(int num_slots, int slot_len, int shift, int offset,
                                       bit enable);
    ra_cfg_t value;
    value = ra_cfg_t'({rng.next(), rng.next(), rng.next(), rng.next(), rng.next(), rng.next()});
    value.enable = enable;
    value.num_slots = NS_W'(num_slots);
    value.slot_len = LS_W'(slot_len);
    value.shift = SHIFT_W'(shift);
    value.offset = OFFSET_W'(offset);
    return value;
  endfunction

  function automatic bit channelizer_change(ra_cfg_t old_set, ra_cfg_t new_set);
    return old_set.enable != new_set.enable || old_set.rate != new_set.rate ||
        old_set.bank != new_set.bank || old_set.freq != new_set.freq;
  endfunction

  // A set with a random geometry of at most geometry_max symbols a frame
  function automatic ra_cfg_t random_cfg(int c, bit enable);
    int num_slots;
    int slot_len;
    do begin
      num_slots = rng.range(NS_MIN, NS_MAX);
      slot_len  = rng.range(LS_MIN, LS_MAX);
    end while (num_slots * slot_len > geometry_max);
    return make_cfg(
        num_slots, slot_len, rng.range(0, 15), step[c] * rng.range(0, offset_max), enable
    );
  endfunction

  function automatic logic signed [SAMP_W-1:0] sample_value();
    case (data_mode)
      0: return SAMP_W'(rng.next());
      1: return SAMP_W'($signed(rng.range(-2048, 2047)));
      default:
      return rng.chance(50) ? SAMP_W'(rng.next()) : (rng.chance(50) ? 16'sh7FFF : 16'sh8000);
    endcase
  endfunction

  function automatic bit item_ready(int c);
    logic [COUNT_W-1:0] behind;
    behind = sample_count - next_item[c];
    return stream_on[c] && behind != 0 && !behind[COUNT_W-1];
  endfunction

  // Samples wait while a carrier's items fall behind, as the channelizer would hold its input.
  function automatic bit backlog_small();
    logic [COUNT_W-1:0] behind;
    for (int k = 0; k < NUM_CAR; k++) begin
      behind = sample_count - next_item[k];
      if (stream_on[k] && !behind[COUNT_W-1] && int'(behind) > lag_max) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void release_oldest(int c);
    frame_if.release_bank[c]  = 1'b1;
    frame_if.release_which[c] = holding[c][0].bank;
    holding[c].delete(0);
    releases++;
  endfunction

  // Whether an item of carrier c presented now, with the given stamp, starts a frame at its
  // decision in the next cycle. A mark of this cycle is in force there.
  function automatic bit starts_next(int c, logic [COUNT_W-1:0] stamp);
    bit                 latched;
    logic [COUNT_W-1:0] start;
    if (model.in_frame[c] || (model.stage_valid && int'(model.stage_hdr.ch) == c)) return 1'b0;
    if (!cfg_if.cfg[c].enable || pending[c]) return 1'b0;
    latched = model.start_valid[c];
    start   = model.start[c];
    if (mark_if.valid) begin
      latched = 1'b1;
      start   = mark_if.stamp + COUNT_W'(cfg_if.cfg[c].offset);
    end
    return latched && at_or_after(stamp, start);
  endfunction

  task automatic drive_cycle();
    int ready_count;
    int chosen;
    int pick;
    bit accept;
    bit in_reset;
    int ready_list  [$];

    in_reset = rst_n !== 1'b1 || quiet_after_reset > 0;
    in_if.valid = 1'b0;
    in_if.hdr = item_hdr_t'(rng.next());
    in_if.i = SAMP_W'(rng.next());
    in_if.q = SAMP_W'(rng.next());
    mark_if.valid = 1'b0;
    mark_if.stamp = rng.next();
    cfg_if.retune = '0;
    cfg_if.flush = '0;
    frame_if.release_bank = '0;
    frame_if.release_which = NUM_CAR'(rng.next());

    // Bank returns, oldest first unless a case asks otherwise
    for (int k = 0; k < NUM_CAR; k++) begin
      if (rst_n !== 1'b1 || seq_paused[k] || holding[k].size() == 0) continue;
      pick = 0;
      if (holding[k].size() > 1 && rng.chance(newest_first_percent)) pick = holding[k].size() - 1;
      if (longint'(holding[k][pick].due) <= cycle) begin
        frame_if.release_bank[k]  = 1'b1;
        frame_if.release_which[k] = holding[k][pick].bank;
        releases++;
        if (pick > 0) releases_newest++;
        holding[k].delete(pick);
      end
    end

    // Control: a set changes only after a cycle with collecting low
    for (int k = 0; k < NUM_CAR; k++) begin
      if (rst_n === 1'b1 && !pending[k] && rng.chance_ppm(commit_ppm)) begin
        pending_set[k] = random_cfg(k, rng.chance(90));
        // Most commits leave the channelizer alone and lose no frame
        if (rng.chance(60)) begin
          pending_set[k].enable = active[k].enable;
          pending_set[k].rate   = active[k].rate;
          pending_set[k].bank   = active[k].bank;
          pending_set[k].freq   = active[k].freq;
        end
        pending[k] = 1'b1;
      end
      if (pending[k] && !col_prev[k] && rst_n === 1'b1) begin
        if (channelizer_change(active[k], pending_set[k])) cfg_if.retune[k] = 1'b1;
        active[k] = pending_set[k];
        cfg_if.cfg[k] = active[k];
        pending[k] = 1'b0;
        commits++;
      end
      if (!in_reset && rng.chance_ppm(retune_ppm)) cfg_if.retune[k] = 1'b1;
      if (!in_reset && rng.chance_ppm(flush_ppm)) begin
        cfg_if.flush[k] = 1'b1;
        if (!model.in_frame[k]) flushes_idle++;
      end
    end

    // Directed triggers on the item now at the start decision
    for (int k = 0; k < NUM_CAR; k++) begin
      if (in_reset) continue;
      if (arm_release_at_start[k] && holding[k].size() == 2 && !frame_if.release_bank[k] &&
          !model.in_frame[k] && model.stage_starts(
              k
          ) && cfg_if.cfg[k].enable) begin
        release_oldest(k);
        arm_release_at_start[k] = 1'b0;
        hits_release_at_start++;
      end
      if (arm_flush_last[k] && model.stage_valid && model.stage_hdr.kind == KIND_DATA &&
          int'(model.stage_hdr.ch) == k && model.in_frame[k] &&
          model.addr[k] == model.length[k] - 1 && !model.stage_starts(
              k
          )) begin
        cfg_if.flush[k]   = 1'b1;
        arm_flush_last[k] = 1'b0;
        hits_flush_last++;
      end
      if (arm_flush_first[k] && !model.in_frame[k] && model.stage_starts(k)) begin
        cfg_if.flush[k] = 1'b1;
        arm_flush_first[k] = 1'b0;
        hits_flush_first++;
      end
      if (arm_retune_first[k] && !model.in_frame[k] && model.stage_starts(k)) begin
        cfg_if.retune[k] = 1'b1;
        arm_retune_first[k] = 1'b0;
        hits_retune_first++;
      end
      if (arm_flush_at[k] >= 0 && model.in_frame[k] && model.addr[k] >= arm_flush_at[k]) begin
        cfg_if.flush[k] = 1'b1;
        arm_flush_at[k] = -1;
        arm_release_at_start[k] = 1'b0;
        arm_release_before[k] = 1'b0;
        hits_flush_mid++;
      end
    end

    // Input sample and its mark
    mark_if.count = sample_count;
    accept = rst_n === 1'b1 && (force_mark || (rng.chance(sample_percent) && backlog_small()));
    if (force_mark) next_mark = sample_count;
    force_mark = 1'b0;
    if (accept && marks_on && sample_count == next_mark) begin
      mark_if.valid = 1'b1;
      mark_if.stamp = sample_count;
      next_mark = next_mark + COUNT_W'(mark_period);
    end

    // One item, at least gap_target cycles after the last one
    since_item++;
    if (!in_reset && rst_n === 1'b1 && since_item >= gap_target) begin
      for (int k = 0; k < NUM_CAR; k++) if (item_ready(k)) ready_list.push_back(k);
      ready_count = ready_list.size();
      if (ready_count > 0) begin
        chosen = ready_list[rng.range(0, ready_count-1)];
        in_if.valid = 1'b1;
        in_if.hdr.ch = CH_W'(chosen);
        in_if.hdr.flush = 1'b0;
        if (rng.chance(apply_percent)) begin
          in_if.hdr.kind  = KIND_APPLY;
          in_if.hdr.flush = rng.chance(50);
          in_if.hdr.stamp = STAMP_W'(next_item[chosen] - 1);
        end else begin
          in_if.hdr.kind  = KIND_DATA;
          in_if.hdr.stamp = STAMP_W'(next_item[chosen]);
          if (arm_mark_at_start[chosen] && accept && !mark_if.valid && starts_next(
                  chosen, next_item[chosen]
              )) begin
            mark_if.valid = 1'b1;
            mark_if.stamp = sample_count;
            arm_mark_at_start[chosen] = 1'b0;
            hits_mark_at_start++;
          end
          if (arm_release_before[chosen] && holding[chosen].size() == 2 &&
              !frame_if.release_bank[chosen] && starts_next(
                  chosen, next_item[chosen]
              )) begin
            release_oldest(chosen);
            arm_release_before[chosen] = 1'b0;
            hits_release_before++;
          end
          in_if.i = sample_value();
          in_if.q = sample_value();
          next_item[chosen] = next_item[chosen] + COUNT_W'(step[chosen]);
        end
        since_item = 0;
        gap_target = rng.range(gap_min, gap_max);
      end
    end

    if (accept) sample_count++;
    if (quiet_after_reset > 0) quiet_after_reset--;
  endtask

  // RUN CONTROL
  task automatic run_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      drive_cycle();
    end
  endtask

  // Runs until the model has started count more frames on carrier c (any carrier for -1).
  task automatic run_frames(int count, int c = -1);
    int target;
    int limit;
    target = frames_of(c) + count;
    limit  = 0;
    while (frames_of(
        c
    ) < target) begin
      run_cycles(1);
      limit++;
      if (limit > RUN_LIMIT) $fatal(1, "%s: %0d frames not started in time", case_name, count);
    end
  endtask

  function automatic int frames_of(int c);
    if (c < 0) return model.frames_started;
    return int'(model.next_number[c]);
  endfunction

  task automatic reset_pulse(int length);
    @(negedge clk);
    $display("cycle %0d: reset for %0d cycles", cycle, length);
    rst_n = 1'b0;
    for (int k = 0; k < NUM_CAR; k++) pending[k] = 1'b0;
    drive_cycle();
    run_cycles(length - 1);
    @(negedge clk);
    rst_n = 1'b1;
    quiet_after_reset = 1;
    since_item = gap_max;
    resets++;
    // First cycle after reset: a mark, a flush and a retune, but no item while ready is low
    force_mark = 1'b1;
    drive_cycle();
    cfg_if.flush  = '1;
    cfg_if.retune = NUM_CAR'(rng.next());
  endtask

  // Every carrier streams items on a grid of its own step from the stamp `from`, and marks fall on
  // the same grid, so that a start lands exactly on an item.
  task automatic align_streams(logic [COUNT_W-1:0] from);
    for (int k = 0; k < NUM_CAR; k++) next_item[k] = from;
    grid_base = from;
  endtask

  task automatic start_marks();
    logic [COUNT_W-1:0] ahead;
    ahead = sample_count + 16 - grid_base;
    next_mark = grid_base + ((ahead + GRID - 1) / GRID) * GRID;
    marks_on = 1'b1;
  endtask

  function automatic int frame_samples(int c);
    return int'(frame_items(active[c])) * step[c];
  endfunction

  // Sets are applied by the driver at the first cycle control may, as a commit would be.
  task automatic commit(int c, ra_cfg_t value);
    pending_set[c] = value;
    pending[c] = 1'b1;
    while (pending[c]) run_cycles(1);
  endtask

  task automatic finish_case();
    int waited;
    for (int k = 0; k < NUM_CAR; k++) begin
      stream_on[k]  = 1'b0;
      seq_paused[k] = 1'b0;
    end
    marks_on = 1'b0;
    commit_ppm = 0;
    flush_ppm = 0;
    retune_ppm = 0;
    hold_min = 0;
    hold_max = 4;
    waited = 0;
    while (waited < DRAIN_CYCLES || holding_any()) begin
      run_cycles(1);
      waited++;
      if (waited > 100_000) $fatal(1, "%s: banks not returned", case_name);
    end
    for (int k = 0; k < NUM_CAR; k++)
      if (model.drops[k].size() != 0) fail($sformatf("carrier %0d: drop events left", k));
  endtask

  function automatic bit holding_any();
    for (int k = 0; k < NUM_CAR; k++) if (holding[k].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void require(bit condition, string text);
    if (!condition) fail($sformatf("%s: case did not reach %s", case_name, text));
  endfunction

  // CASES
  // Defaults: four carriers of 2 slots of 48 symbols, items every 17 to 24 cycles, banks held
  // for a short time, and a mark period of one frame of the longest carrier.
  task automatic defaults();
    gap_min = 17;
    gap_max = 24;
    gap_target = 0;
    since_item = 0;
    sample_percent = 60;
    lag_max = 32;
    apply_percent = 0;
    data_mode = 0;
    marks_on = 1'b0;
    flush_ppm = 0;
    retune_ppm = 0;
    commit_ppm = 0;
    geometry_max = 96;
    offset_max = 16;
    hold_min = 10;
    hold_max = 200;
    newest_first_percent = 0;
    for (int k = 0; k < NUM_CAR; k++) begin
      step[k] = 4;
      stream_on[k] = 1'b1;
      seq_paused[k] = 1'b0;
      arm_flush_last[k] = 1'b0;
      arm_flush_first[k] = 1'b0;
      arm_retune_first[k] = 1'b0;
      arm_flush_at[k] = -1;
      arm_mark_at_start[k] = 1'b0;
    end
  endtask

  // Enables every carrier with a fixed geometry and waits past the first frame, which the
  // retune of the enabling commit drops.
  task automatic enable_all(int num_slots, int slot_len, int offset_steps);
    for (int k = 0; k < NUM_CAR; k++)
      commit(k, make_cfg(num_slots, slot_len, rng.range(0, 15), step[k] * offset_steps, 1'b1));
  endtask

  task automatic set_mark_period_frames(int numerator, int denominator);
    int longest;
    longest = 0;
    for (int k = 0; k < NUM_CAR; k++) if (frame_samples(k) > longest) longest = frame_samples(k);
    mark_period = longest * numerator / denominator;
  endtask

  // Frames back to back: the mark period is exactly one frame, items come close together and the
  // sequencer returns every bank before the next frame ends.
  task automatic case_back_to_back();
    gap_min  = 1;
    gap_max  = 3;
    hold_min = 1;
    hold_max = 300;
    for (int k = 0; k < NUM_CAR; k++) step[k] = 2;
    enable_all(2, 48, 0);
    set_mark_period_frames(1, 1);
    start_marks();
    run_frames(10 * NUM_CAR);
    require(model.frames_done >= 8 * NUM_CAR, "eight frames a carrier handed over");
    require(model.status_count[FST_RETUNE] == NUM_CAR, "one RETUNE frame a carrier");
  endtask

  // The sequencer keeps both banks of carrier 0, so its next frame is DROPPED, then returns them
  // one at a time, newest first once, and frames are collected again.
  task automatic case_dropped();
    enable_all(2, 48, 0);
    set_mark_period_frames(1, 1);
    start_marks();
    run_frames(2, 0);
    seq_paused[0] = 1'b1;
    hold_min = 0;
    hold_max = 0;
    run_frames(5, 0);

    // Newest bank back first, the other one much later
    while (holding[0].size() < 2) run_cycles(1);
    holding[0][0] = '{bank: holding[0][0].bank, due: 64'(cycle + 4 * frame_samples(0) * gap_max)};
    newest_first_percent = 100;
    seq_paused[0] = 1'b0;
    run_frames(6, 0);
    newest_first_percent = 0;

    // A bank returned in the cycle of a start decision serves only later cycles, so that frame is
    // DROPPED, and one returned in the cycle before serves it.
    seq_paused[0] = 1'b1;
    for (int round = 0; round < 3; round++) begin
      while (holding[0].size() < 2) run_cycles(1);
      arm_release_at_start[0] = 1'b1;
      while (arm_release_at_start[0]) run_cycles(1);
      while (holding[0].size() < 2) run_cycles(1);
      arm_release_before[0] = 1'b1;
      while (arm_release_before[0]) run_cycles(1);
    end

    // Held again, then banks back in order after up to two frames each
    run_frames(4, 0);
    seq_paused[0] = 1'b0;
    hold_max = 2 * frame_samples(0) * gap_max / step[0];
    run_frames(12, 0);
    require(model.status_count[FST_DROPPED] >= 3, "three DROPPED frames");
    require(model.dropped_then_done >= 2, "a frame handed over after a DROPPED one");
    require(model.other_bank_taken >= 1, "a frame in the other bank while the preferred is held");
    require(hits_release_at_start == 3 && hits_release_before == 3,
            "banks returned with and just before a start");
  endtask

  // A mark period one item short of a frame puts the next start on the frame's last sample, and a
  // period one input sample longer just misses it. Then a period of half a frame.
  task automatic case_short();
    for (int k = 0; k < NUM_CAR; k++) step[k] = 4;
    enable_all(2, 48, 0);
    mark_period = frame_samples(0) - step[0];
    start_marks();
    run_frames(6 * NUM_CAR);
    require(model.status_count[FST_SHORT] >= 4, "SHORT at the last sample");
    mark_period = frame_samples(0) - step[0] + 1;
    run_frames(6 * NUM_CAR);
    mark_period = frame_samples(0) / 2;
    run_frames(4 * NUM_CAR);
    mark_period = frame_samples(0);
    run_frames(4 * NUM_CAR);
    require(model.status_count[FST_SHORT] >= 8, "eight SHORT frames");
    require(model.frames_done >= 2 * NUM_CAR, "frames handed over around the SHORT ones");
  endtask

  // Flushes in the middle of a frame, at its last sample, at its first sample, right after its
  // first sample and between frames.
  task automatic case_flush();
    enable_all(2, 48, 0);
    set_mark_period_frames(5, 4);
    start_marks();
    run_frames(2 * NUM_CAR);
    for (int round = 0; round < 3; round++) begin
      for (int k = 0; k < NUM_CAR; k++) arm_flush_at[k] = rng.range(1, 300);
      run_frames(2 * NUM_CAR);
      for (int k = 0; k < NUM_CAR; k++) arm_flush_last[k] = 1'b1;
      run_frames(2 * NUM_CAR);
      for (int k = 0; k < NUM_CAR; k++) arm_flush_first[k] = 1'b1;
      run_frames(2 * NUM_CAR);
      for (int k = 0; k < NUM_CAR; k++) arm_flush_at[k] = 0;
      run_frames(2 * NUM_CAR);
    end
    flush_ppm = 20;
    run_frames(4 * NUM_CAR);
    require(model.status_count[FST_CUT] >= 8, "eight CUT frames");
    require(hits_flush_last >= 3, "a flush with the last sample");
    require(hits_flush_first >= 3, "a flush with the first sample");
    require(flushes_idle >= 1, "a flush between frames");
  endtask

  // Commits that change a channelizer field, a retune during a frame, a retune with the first
  // sample, and a retune on a SHORT frame's restart.
  task automatic case_retune();
    enable_all(2, 48, 0);
    set_mark_period_frames(5, 4);
    start_marks();
    run_frames(2 * NUM_CAR);
    for (int round = 0; round < 2; round++) begin
      for (int k = 0; k < NUM_CAR; k++) begin
        ra_cfg_t value;
        value = active[k];
        value.freq = rng.next();
        value.bank = RA_BANK_W'(rng.next());
        commit(k, value);
      end
      run_frames(3 * NUM_CAR);
      for (int k = 0; k < NUM_CAR; k++) arm_retune_first[k] = 1'b1;
      run_frames(2 * NUM_CAR);
      retune_ppm = 20;
      run_frames(3 * NUM_CAR);
      retune_ppm = 0;
    end
    mark_period = frame_samples(0) / 2;
    retune_ppm  = 20;
    run_frames(4 * NUM_CAR);
    retune_ppm = 0;
    set_mark_period_frames(5, 4);
    // Disable and enable again: the number restarts at zero
    commit(NUM_CAR - 1, make_cfg(2, 48, 3, 0, 1'b0));
    run_cycles(20_000);
    require(model.next_number[NUM_CAR-1] == 0, "a number held at zero while disabled");
    commit(NUM_CAR - 1, make_cfg(2, 48, 3, 0, 1'b1));
    run_frames(3, NUM_CAR - 1);
    run_frames(2 * NUM_CAR);
    require(model.status_count[FST_RETUNE] >= 3 * NUM_CAR, "RETUNE after every retune");
    require(hits_retune_first >= 2 * NUM_CAR, "a retune with the first sample");
  endtask

  // The offset is longer than the part of the period that the frame leaves free, so every mark
  // comes during a frame and latches a start past its end. It stays well short of the period,
  // because the items trail the marks by up to lag_max samples.
  task automatic case_long_offset();
    int free_part;
    for (int k = 0; k < NUM_CAR; k++) step[k] = 4;
    for (int k = 0; k < NUM_CAR; k++) commit(k, make_cfg(2, 48, 5, 0, 1'b1));
    mark_period = frame_samples(0) + frame_samples(0) / 8;
    free_part   = mark_period - frame_samples(0);
    for (int k = 0; k < NUM_CAR; k++) begin
      ra_cfg_t value;
      value = active[k];
      value.offset = OFFSET_W'(free_part + (k + 1) * frame_samples(k) / 8);
      require(int'(value.offset) > free_part, "an offset longer than the free part");
      commit(k, value);
    end
    start_marks();
    run_frames(12 * NUM_CAR);
    require(model.frames_done >= 10 * NUM_CAR, "every frame collected");
    require(model.status_count[FST_SHORT] == 0, "no SHORT frame");
  endtask

  // A mark comes with the item that meets a carrier's latched start, so it replaces that start and
  // the item starts nothing. A later item meets the new start. Items come close together, so that
  // the count waits seldom and a sample is often accepted with the item.
  task automatic case_mark_at_start();
    int limit;
    gap_min = 1;
    gap_max = 3;
    enable_all(2, 48, 0);
    set_mark_period_frames(1, 1);
    start_marks();
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < NUM_CAR; k++) begin
        arm_mark_at_start[k] = 1'b1;
        limit = 0;
        while (arm_mark_at_start[k]) begin
          run_cycles(1);
          limit++;
          if (limit > RUN_LIMIT) $fatal(1, "%s: no item met carrier %0d's start", case_name, k);
        end
        run_frames(1, k);
      end
    end
    require(hits_mark_at_start == 4 * NUM_CAR, "a mark with the item at its start");
  endtask

  // Full-size frames of one carrier: N_S = 16 and L_S = 128 fill the bank to its last address.
  task automatic case_full_bank();
    gap_min = 1;
    gap_max = 2;
    for (int k = 1; k < NUM_CAR; k++) stream_on[k] = 1'b0;
    step[0] = 1;
    commit(0, make_cfg(16, 128, 4, 0, 1'b1));
    mark_period = frame_samples(0);
    start_marks();
    run_frames(4, 0);
    require(model.frames_done >= 2, "two full frames");
  endtask

  // Shift 0 saturates most samples, shift 15 rounds them to a few values.
  task automatic case_saturation();
    data_mode = 2;
    for (int k = 0; k < NUM_CAR; k++)
      commit(k, make_cfg(2, 48, (k == 0) ? 0 : (k == 1) ? 15 : k, 0, 1'b1));
    set_mark_period_frames(1, 1);
    start_marks();
    run_frames(4 * NUM_CAR);
    require(model.saturations >= 100, "saturated samples");
  endtask

  // Stamps cross the 32-bit wrap, and APPLY items are mixed into the stream. The first and last
  // carriers trail the sample count by up to LAG_LIMIT samples, so that about a third of their items have
  // a 16-bit stamp above the count's low bits. The mark period must exceed that lag, or each start
  // would be replaced before the items reach it, so the frames are full-size to fill the period.
  task automatic case_wrap();
    gap_min = 1;
    gap_max = 2;
    sample_percent = 100;
    apply_percent = 5;
    lag_max = LAG_LIMIT;
    sample_count = 32'hFFFE_0000;
    align_streams(sample_count);
    for (int k = 1; k < NUM_CAR - 1; k++) stream_on[k] = 1'b0;
    for (int k = 0; k < NUM_CAR; k++) step[k] = 2;
    enable_all(16, 128, 3);
    mark_period = LAG_LIMIT + frame_samples(0) + 1024;
    start_marks();
    run_frames(8, 0);
    require(sample_count < 32'h8000_0000, "the stamp wrap");
    require(model.frames_done >= ((NUM_CAR > 1) ? 12 : 6), "frames handed over");
  endtask

  // Resets during collection, with a mark, flush and retune in the first cycle after each and an
  // item in the second. The last one meets a sample at its store decision.
  task automatic case_reset();
    enable_all(2, 48, 0);
    set_mark_period_frames(1, 1);
    start_marks();
    for (int round = 0; round < 4; round++) begin
      run_frames(NUM_CAR + 1);
      run_cycles(rng.range(1, 2000));
      reset_pulse(rng.range(1, 4));
    end

    // A reset in the cycle in which a sample of a frame in collection is at its decision
    run_frames(NUM_CAR + 1);
    do
      run_cycles(1);
    while (!(in_if.valid && in_if.hdr.kind == KIND_DATA && model.in_frame[in_if.hdr.ch] &&
             !(model.stage_valid && model.stage_hdr.ch == in_if.hdr.ch)));
    reset_pulse(1);
    run_frames(3 * NUM_CAR);
    require(resets == 5, "five resets");
  endtask

  // RANDOM MIX
  // Phases of random geometry, spacing, hold times, marks, commits, flushes, retunes, APPLY items
  // and one reset.
  task automatic case_random(int phases);
    int reset_phase;
    int longest;
    reset_phase  = rng.range(1, phases - 1);
    sample_count = rng.next();
    align_streams(sample_count);
    geometry_max = 128;
    for (int k = 0; k < NUM_CAR; k++) begin
      step[k] = 2 << rng.range(0, 1);
      commit(k, random_cfg(k, 1'b1));
    end
    start_marks();
    for (int phase = 0; phase < phases; phase++) begin
      longest = geometry_max * RA_SPS * 4;
      gap_min = rng.chance(30) ? 1 : 17;
      gap_max = gap_min + rng.range(0, 6);
      apply_percent = rng.range(0, 5);
      data_mode = rng.range(0, 2);
      hold_min = rng.range(0, 100);
      hold_max = hold_min + 2000;
      newest_first_percent = rng.range(0, 50);
      commit_ppm = rng.chance(50) ? 5 : 0;
      flush_ppm = rng.chance(50) ? rng.range(5, 20) : 0;
      retune_ppm = rng.chance(30) ? 5 : 0;
      mark_period = longest * (rng.chance(20) ? rng.range(40, 99) : rng.range(100, 130)) / 100;
      lag_max = rng.range(16, mark_period / 2);
      // A stream that comes back resumes near the count, on its own grid
      for (int k = 0; k < NUM_CAR; k++) begin
        bit was_on;
        was_on = stream_on[k];
        stream_on[k] = rng.chance(90) || k == 0;
        if (stream_on[k] && !was_on)
          next_item[k] = next_item[k] + (sample_count - next_item[k]) / step[k] * step[k];
      end
      // Carrier 0 streams and is enabled in every phase, so that every phase has frames
      if (!active[0].enable && !pending[0]) begin
        pending_set[0] = random_cfg(0, 1'b1);
        pending[0] = 1'b1;
      end
      // Banks held for about two frames make DROPPED frames
      if (rng.chance(30)) begin
        hold_min = 2 * geometry_max * RA_SPS * NUM_CAR * gap_max;
        hold_max = hold_min + hold_min / 2;
      end
      // A dense spacing is kept free of drop events, whose queue the channelizer's spacing bounds.
      if (gap_min == 1) begin
        flush_ppm = 0;
        retune_ppm = 0;
        commit_ppm = 0;
        mark_period = longest;
        hold_max = hold_min + 2000;
      end
      run_frames((NUM_CAR > 1) ? 2 * NUM_CAR : 4);
      if (phase == reset_phase) reset_pulse(rng.range(1, 4));
    end
    require(model.frames_done >= phases, "frames handed over");
  endtask

  // MAIN
  initial begin
    int seed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("case=%s", case_name)) case_name = "random";
    rng = new(seed);
    model = new();
    sample_count = rng.next();
    align_streams(sample_count);
    defaults();
    resets = 0;
    commits = 0;
    releases = 0;
    releases_newest = 0;
    hits_flush_last = 0;
    hits_flush_first = 0;
    hits_retune_first = 0;
    hits_flush_mid = 0;
    hits_release_at_start = 0;
    hits_release_before = 0;
    hits_mark_at_start = 0;
    flushes_idle = 0;
    quiet_after_reset = 0;
    force_mark = 1'b0;
    mark_period = 4096;
    for (int k = 0; k < NUM_CAR; k++) begin
      active[k] = '0;
      pending[k] = 1'b0;
      col_prev[k] = 1'b1;
      seq_holds[k][0] = 1'b0;
      seq_holds[k][1] = 1'b0;
      cfg_if.cfg[k] = '0;
    end
    cfg_if.retune = '0;
    cfg_if.flush = '0;
    frame_if.release_bank = '0;
    frame_if.release_which = '0;
    in_if.valid = 1'b0;
    in_if.hdr = '0;
    in_if.i = '0;
    in_if.q = '0;
    mark_if.valid = 1'b0;
    mark_if.stamp = '0;
    mark_if.count = '0;

    repeat (4) begin
      @(negedge clk);
      drive_cycle();
    end
    @(negedge clk);
    rst_n = 1'b1;
    quiet_after_reset = 1;
    drive_cycle();

    case (case_name)
      "back_to_back": case_back_to_back();
      "dropped": case_dropped();
      "short": case_short();
      "flush": case_flush();
      "retune": case_retune();
      "long_offset": case_long_offset();
      "mark_at_start": case_mark_at_start();
      "full_bank": case_full_bank();
      "saturation": case_saturation();
      "wrap": case_wrap();
      "reset": case_reset();
      "random": case_random(8);
      default: $fatal(1, "unknown case %s", case_name);
    endcase
    finish_case();

    $display("%s seed %0d: %0d cycles, %0d frames started, %0d handed over, %0d writes", case_name,
             seed, cycle, model.frames_started, model.frames_done, model.writes);
    $display("drops CUT %0d DROPPED %0d SHORT %0d RETUNE %0d, saturated samples %0d",
             model.status_count[FST_CUT], model.status_count[FST_DROPPED],
             model.status_count[FST_SHORT], model.status_count[FST_RETUNE], model.saturations);
    $display("commits %0d, releases %0d (%0d newest first), resets %0d", commits, releases,
             releases_newest, resets);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule

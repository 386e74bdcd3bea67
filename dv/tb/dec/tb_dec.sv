// Decoder testbench: jobs against the reference decoder, with the deinterleaver played here.
module tb_dec;
  import rdm_pkg::*;
  import tb_dec_pkg::*;

  parameter int unsigned NUM_CH = 48;

  localparam int unsigned BLOCK_CYCLES = 600;  // budget of one 256-step block
  localparam int unsigned WATCHDOG = 200_000;  // cycles without an output item
  localparam int unsigned JOB_LIMIT = (NUM_CH > 8) ? 160 : 24;  // jobs in the decoder

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  rdm_frm_dec_if in_if ();
  rdm_dil_rd_if dil_if ();
  rdm_dec_out_if out_if ();
  logic overflow;
  rdm_overflow_if overflow_flags ();

  assign overflow = overflow_flags.dec_flag;

  rdm_dec #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (in_if.sink),
      .dil     (dil_if.reader),
      .out     (out_if.source),
      .overflow(overflow_flags.dec)
  );

  // RUN STATE
  int      errors = 0;
  int      cycle = 0;
  int      last_progress = 0;
  bit      sink_stall;
  int      next_id = 0;
  dec_job  send_queue                                         [$];
  dec_job  read_blocks                                        [$];
  expect_t expected                                           [$];
  int      in_flight = 0;
  bit      flush_now = 1'b0;  // the driver sends back to back
  bit      first_after_reset = 1'b0;

  // Statistics
  int jobs_sent = 0;
  int items_checked = 0;
  int pay_checked = 0;
  int mismatches_seen = 0;
  int blocks_sent = 0;
  int clean_blocks = 0;
  int resets_done = 0;
  int accept_cycle        [int];
  int max_latency = 0;

  int reset_age = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    $error("tb_dec: %s", message);
  endfunction

  // JOB BUILDERS
  typedef enum int {
    CONTENT_CLEAN,
    CONTENT_NOISY,
    CONTENT_ERASED,
    CONTENT_ZERO,
    CONTENT_ALL_ERASED,
    CONTENT_EXTREME,
    CONTENT_RANDOM
  } content_e;

  int half_of[int];

  function automatic dec_job new_job(job_kind_e kind, int ch);
    dec_job job;
    job       = new();
    job.kind  = kind;
    job.id    = next_id++;
    job.ch    = ch;
    job.stamp = $urandom_range(16'hFFFF, 0);
    return job;
  endfunction

  function automatic dec_job make_block(int ch, int rows, int cols, content_e content);
    dec_job job;
    int     points     [];
    int     length;
    int     amplitude;
    int     sigma;
    int     erase_rate;

    job      = new_job(JOB_KIND_BLOCK, ch);
    job.rows = rows;
    job.cols = cols;
    if (!half_of.exists(ch)) half_of[ch] = 0;
    job.half    = half_of[ch];
    half_of[ch] = 1 - half_of[ch];
    length      = rows * cols;
    job.soft_i  = new[length];
    job.soft_q  = new[length];
    job.fade    = new[length];
    job.payload = new[0];

    amplitude  = $urandom_range(63, 18);
    sigma      = 0;
    erase_rate = 0;
    case (content)
      CONTENT_NOISY: sigma = $urandom_range(40, 4);
      CONTENT_ERASED: begin
        sigma      = $urandom_range(12, 0);
        erase_rate = $urandom_range(40, 5);
      end
      default:       ;
    endcase

    if (content inside {CONTENT_CLEAN, CONTENT_NOISY, CONTENT_ERASED}) begin
      encode_block(job, points);
      for (int step = 0; step < length; step++) begin
        modulate(points[step], amplitude, sigma, job.soft_i[step], job.soft_q[step]);
        job.fade[step] = $urandom_range(99, 0) < erase_rate;
        if (job.fade[step] && $urandom_range(1, 0) == 1) begin
          job.soft_i[step] = $urandom_range(2 * SOFT_MAX, 0) - SOFT_MAX;
          job.soft_q[step] = $urandom_range(2 * SOFT_MAX, 0) - SOFT_MAX;
        end
      end
    end else begin
      for (int step = 0; step < length; step++) begin
        case (content)
          CONTENT_ZERO: begin
            job.soft_i[step] = 0;
            job.soft_q[step] = 0;
            job.fade[step]   = 1'b0;
          end
          CONTENT_ALL_ERASED: begin
            job.soft_i[step] = $urandom_range(2 * SOFT_MAX, 0) - SOFT_MAX;
            job.soft_q[step] = $urandom_range(2 * SOFT_MAX, 0) - SOFT_MAX;
            job.fade[step]   = 1'b1;
          end
          CONTENT_EXTREME: begin
            job.soft_i[step] = ($urandom_range(2, 0) - 1) * SOFT_MAX;
            job.soft_q[step] = ($urandom_range(2, 0) - 1) * SOFT_MAX;
            job.fade[step]   = $urandom_range(9, 0) == 0;
          end
          default: begin
            job.soft_i[step] = $urandom_range(2 * SOFT_MAX, 0) - SOFT_MAX;
            job.soft_q[step] = $urandom_range(2 * SOFT_MAX, 0) - SOFT_MAX;
            job.fade[step]   = $urandom_range(7, 0) == 0;
          end
        endcase
      end
    end
    job.clean = content == CONTENT_CLEAN;
    if (job.clean) clean_blocks++;
    return job;
  endfunction

  function automatic dec_job make_marker(job_kind_e kind, int ch);
    dec_job job;
    job       = new_job(kind, ch);
    job.cause = $urandom_range(3, 0);
    job.flush = $urandom_range(1, 0);
    if (kind == JOB_KIND_APPLY) half_of[ch] = 0;
    return job;
  endfunction

  function automatic void queue_job(dec_job job);
    send_queue.push_back(job);
  endfunction

  function automatic void random_shape(output int rows, output int cols);
    do begin
      rows = $urandom_range(16, 1);
      cols = $urandom_range(16, 1);
    end while (rows * cols < 16);
  endfunction

  // VECTOR FILES
  // Jobs and expected items from the bit-exact model. They carry no stamps, so stamps are
  // drawn here and only checked in generated runs.
  bit      use_vectors = 1'b0;
  expect_t model_items        [$];
  int      model_disagree = 0;

  function automatic expect_t parse_item(string line);
    expect_t item;
    string   word;
    int      fields;
    int      values [4];
    item = '{kind: EXP_OPEN, default: 0};
    fields = $sscanf(line, "%s %d %d %d %d", word, values[0], values[1], values[2], values[3]);
    item.ch = values[0];
    case (word)
      "OPEN":  item.kind = EXP_OPEN;
      "CLOSE": begin
        item.kind  = EXP_CLOSE;
        item.cause = values[1];
      end
      "APPLY": item.kind = EXP_APPLY;
      "PAY": begin
        item.kind     = EXP_PAY;
        item.bits     = values[1];
        item.fade     = values[2];
        item.mismatch = values[3];
      end
      default: $fatal(1, "tb_dec: bad output line '%s' (%0d fields)", line, fields);
    endcase
    return item;
  endfunction

  function automatic void load_vectors(string directory);
    int     file;
    string  line;
    string  word;
    int     values [4];
    int     fields;
    dec_job job;

    file = $fopen({directory, "/jobs.txt"}, "r");
    if (file == 0) $fatal(1, "tb_dec: cannot open %s/jobs.txt", directory);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      fields = $sscanf(line, "%s %d %d %d %d", word, values[0], values[1], values[2], values[3]);
      case (word)
        "OPEN":  job = new_job(JOB_KIND_OPEN, values[0]);
        "CLOSE": begin
          job       = new_job(JOB_KIND_CLOSE, values[0]);
          job.cause = values[1];
        end
        "APPLY": begin
          job       = new_job(JOB_KIND_APPLY, values[0]);
          job.flush = values[1];
        end
        "BLOCK": begin
          job        = new_job(JOB_KIND_BLOCK, values[0]);
          job.half   = values[1];
          job.rows   = values[2];
          job.cols   = values[3];
          job.soft_i = new[job.length()];
          job.soft_q = new[job.length()];
          job.fade   = new[job.length()];
          for (int step = 0; step < job.length(); step++) begin
            int symbol[3];
            do begin
              if ($fgets(line, file) == 0) $fatal(1, "tb_dec: jobs.txt ends inside a block");
            end while (line.len() == 0 || line[0] == "#");
            if ($sscanf(line, "%d %d %d", symbol[0], symbol[1], symbol[2]) != 3) begin
              $fatal(1, "tb_dec: bad symbol line '%s'", line);
            end
            job.soft_i[step] = symbol[0];
            job.soft_q[step] = symbol[1];
            job.fade[step]   = symbol[2] != 0;
          end
        end
        default: $fatal(1, "tb_dec: bad job line '%s' (%0d fields)", line, fields);
      endcase
      queue_job(job);
    end
    $fclose(file);

    file = $fopen({directory, "/out.txt"}, "r");
    if (file == 0) $fatal(1, "tb_dec: cannot open %s/out.txt", directory);
    while ($fgets(
        line, file
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      model_items.push_back(parse_item(line));
    end
    $fclose(file);
    $display("tb_dec: %0d jobs and %0d expected items from %s", send_queue.size(),
             model_items.size(), directory);
  endfunction

  // The model's items of one accepted job replace the reference's, which must agree with them.
  function automatic void take_model_items(dec_job job, int first);
    int count;
    count = expected.size() - first;
    for (int index = 0; index < count; index++) begin
      expect_t mine;
      expect_t model;
      mine = expected[first+index];
      if (model_items.size() == 0) begin
        $fatal(1, "tb_dec: out.txt ends before job %0d", job.id);
      end
      model = model_items.pop_front();
      if (model.kind != mine.kind || model.ch != mine.ch || model.bits != mine.bits
          || model.fade != mine.fade || model.mismatch != mine.mismatch
          || model.cause != mine.cause) begin
        model_disagree++;
        fail($sformatf(
             "job %0d item %0d: model says %s ch %0d bits %0d fade %0d mismatch %0d cause %0d, reference %s ch %0d bits %0d fade %0d mismatch %0d cause %0d",
             job.id,
             index,
             model.kind.name(),
             model.ch,
             model.bits,
             model.fade,
             model.mismatch,
             model.cause,
             mine.kind.name(),
             mine.ch,
             mine.bits,
             mine.fade,
             mine.mismatch,
             mine.cause
             ));
      end
      model.stamp   = mine.stamp;
      model.flush   = mine.flush;
      model.job_end = mine.job_end;
      model.job_id  = mine.job_id;
      model.step    = mine.step;
      expected[first + index] = model;
    end
  endfunction

  // Expected items of an accepted job, from the reference decoder.
  function automatic void expect_job(dec_job job);
    int first_item;
    first_item = expected.size();
    expect_one(job);
    if (use_vectors) begin
      take_model_items(job, first_item);
    end
  endfunction

  function automatic void expect_one(dec_job job);
    expect_t item;
    item         = '{kind: EXP_OPEN, default: 0};
    item.ch      = job.ch;
    item.stamp   = job.stamp;
    item.job_id  = job.id;
    item.job_end = 1'b1;
    case (job.kind)
      JOB_KIND_OPEN: begin
        item.kind = EXP_OPEN;
        expected.push_back(item);
      end
      JOB_KIND_CLOSE: begin
        item.kind  = EXP_CLOSE;
        item.cause = job.cause;
        expected.push_back(item);
      end
      JOB_KIND_APPLY: begin
        item.kind  = EXP_APPLY;
        item.flush = job.flush;
        expected.push_back(item);
      end
      default: begin
        int first;
        first = expected.size();
        decode_block(job, expected);
        if (job.clean) begin
          for (int step = 0; step < job.payload.size(); step++) begin
            if (expected[first+step].bits != job.payload[step]) begin
              $fatal(1, "tb_dec: reference decoder missed a clean block at step %0d", step);
            end
          end
        end
      end
    endcase
  endfunction

  // DRIVER
  dec_job current;
  int     gap_percent = 30;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_if.valid <= 1'b0;
      current = null;
    end else begin
      if (in_if.valid && in_if.ready) begin
        if (first_after_reset) begin
          first_after_reset = 1'b0;
        end
        jobs_sent++;
        in_flight++;
        accept_cycle[current.id] = cycle;
        if (current.kind == JOB_KIND_BLOCK) begin
          read_blocks.push_back(current);
          blocks_sent++;
        end
        expect_job(current);
        current = null;
        in_if.valid <= 1'b0;
      end else if (in_if.valid && first_after_reset) begin
        fail("job not taken in the first cycle after reset");
        first_after_reset = 1'b0;
      end

      if (current == null && send_queue.size() != 0 && in_flight < JOB_LIMIT
          && (flush_now || first_after_reset || $urandom_range(
              99, 0
          ) >= gap_percent)) begin
        current = send_queue.pop_front();
        in_if.valid <= 1'b1;
        in_if.hdr.ch <= CH_W'(current.ch);
        in_if.hdr.kind <= (current.kind == JOB_KIND_APPLY) ? KIND_APPLY : KIND_DATA;
        in_if.hdr.flush <= (current.kind == JOB_KIND_APPLY) ? current.flush[0] : 1'b0;
        in_if.hdr.stamp <= STAMP_W'(current.stamp);
        in_if.job        <= (current.kind == JOB_KIND_OPEN)  ? JOB_OPEN :
                            (current.kind == JOB_KIND_CLOSE) ? JOB_CLOSE :
                            (current.kind == JOB_KIND_BLOCK) ? JOB_BLOCK :
                            job_e'($urandom_range(
            2, 0
        ));
        in_if.half <= current.half[0];
        in_if.rows <= 5'(current.rows);
        in_if.cols <= 5'(current.cols);
        in_if.cause <= end_cause_e'(current.cause);
      end
    end
  end

  // DEINTERLEAVER OWNER
  logic [DIL_W-1:0] dil_stage;
  int               read_step = 0;

  always @(posedge clk) begin
    dil_if.data <= dil_stage;
    dil_stage   <= 'x;
    if (!rst_n) begin
      read_step = 0;
    end else if (dil_if.en) begin
      if (read_blocks.size() == 0) begin
        fail("deinterleaver read with no BLOCK outstanding");
      end else begin
        dec_job block;
        int     row;
        int     col;
        block = read_blocks[0];
        row   = read_step / block.cols;
        col   = read_step % block.cols;
        if (dil_if.ch != CH_W'(block.ch) || dil_if.half != block.half[0]
            || dil_if.row != 4'(row) || dil_if.col != 4'(col)) begin
          fail($sformatf(
               "read ch %0d half %0d row %0d col %0d, expected %0d %0d %0d %0d",
               dil_if.ch,
               dil_if.half,
               dil_if.row,
               dil_if.col,
               block.ch,
               block.half,
               row,
               col
               ));
        end
        dil_stage <= block.word(read_step);
        read_step++;
        if (read_step == block.length()) begin
          read_step = 0;
          void'(read_blocks.pop_front());
        end
      end
    end
  end

  // SINK
  initial begin
    out_if.ready = 1'b1;
    sink_stall   = $test$plusargs("DEC_SINK_STALL");
    wait (rst_n);
    forever begin
      @(posedge clk);
      if (sink_stall) begin
        case ($urandom_range(
            9, 0
        ))
          0:       out_if.ready <= 1'b0;
          1, 2, 3: out_if.ready <= $urandom_range(1, 0);
          default: out_if.ready <= 1'b1;
        endcase
        if ($urandom_range(499, 0) == 0) begin
          out_if.ready <= 1'b0;
          repeat ($urandom_range(60, 10)) @(posedge clk);
          out_if.ready <= 1'b1;
        end
      end
    end
  end

  // SCOREBOARD
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_age > 0 && out_if.valid) begin
        fail("output item valid in reset");
      end
      reset_age++;
    end else if (out_if.valid && out_if.ready) begin
      reset_age = 0;
      last_progress = cycle;
      if (expected.size() == 0) begin
        fail($sformatf("unexpected output item %s ch %0d", out_if.item.name(), out_if.hdr.ch));
      end else begin
        expect_t item;
        string   seen;
        item = expected.pop_front();
        seen = $sformatf(
            "%s ch %0d stamp %0h bits %0d fade %0d mismatch %0d cause %0d kind %0d",
            out_if.item.name(),
            out_if.hdr.ch,
            out_if.hdr.stamp,
            out_if.bits,
            out_if.fade,
            out_if.mismatch,
            out_if.cause,
            out_if.hdr.kind
        );
        items_checked++;
        case (item.kind)
          EXP_APPLY: begin
            if (out_if.hdr.kind != KIND_APPLY || out_if.hdr.ch != CH_W'(item.ch)
                || out_if.hdr.flush != item.flush[0]
                || out_if.hdr.stamp != STAMP_W'(item.stamp)) begin
              fail($sformatf(
                   "job %0d: expected APPLY ch %0d flush %0d, saw %s",
                   item.job_id,
                   item.ch,
                   item.flush,
                   seen
                   ));
            end
          end
          EXP_OPEN, EXP_CLOSE: begin
            if (out_if.hdr.kind != KIND_DATA || out_if.hdr.ch != CH_W'(item.ch)
                || out_if.hdr.stamp != STAMP_W'(item.stamp)
                || out_if.item != ((item.kind == EXP_OPEN) ? OITEM_OPEN : OITEM_CLOSE)
                || (item.kind == EXP_CLOSE && out_if.cause != end_cause_e'(item.cause))) begin
              fail($sformatf(
                   "job %0d: expected %s ch %0d cause %0d, saw %s",
                   item.job_id,
                   item.kind.name(),
                   item.ch,
                   item.cause,
                   seen
                   ));
            end
          end
          default: begin
            pay_checked++;
            mismatches_seen += out_if.mismatch;
            if (out_if.hdr.kind != KIND_DATA || out_if.item != OITEM_PAY
                || out_if.hdr.ch != CH_W'(item.ch) || out_if.hdr.stamp != STAMP_W'(item.stamp)
                || out_if.bits != 2'(item.bits) || out_if.fade != item.fade[0]
                || out_if.mismatch != item.mismatch[0]) begin
              fail($sformatf(
                   "job %0d step %0d: expected PAY ch %0d bits %0d fade %0d mismatch %0d, saw %s",
                   item.job_id,
                   item.step,
                   item.ch,
                   item.bits,
                   item.fade,
                   item.mismatch,
                   seen
                   ));
            end
          end
        endcase
        if (item.job_end) begin
          in_flight--;
          if (accept_cycle.exists(item.job_id)) begin
            if (cycle - accept_cycle[item.job_id] > max_latency) begin
              max_latency = cycle - accept_cycle[item.job_id];
            end
            accept_cycle.delete(item.job_id);
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && overflow) fail("overflow pulse");
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (expected.size() == 0 && send_queue.size() == 0) begin
      last_progress = cycle;
    end
    if (cycle - last_progress > WATCHDOG) begin
      $fatal(1, "tb_dec: no output for %0d cycles with %0d items expected", WATCHDOG,
             expected.size());
    end
  end

  // PHASES
  task automatic wait_idle();
    while (send_queue.size() != 0 || expected.size() != 0 || current != null) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    send_queue.delete();
    read_blocks.delete();
    expected.delete();
    accept_cycle.delete();
    in_flight = 0;
    half_of.delete();
    resets_done++;
    rst_n <= 1'b1;
  endtask

  task automatic burst(int ch, int rows, int cols, content_e content);
    queue_job(make_marker(JOB_KIND_OPEN, ch));
    queue_job(make_block(ch, rows, cols, content));
    queue_job(make_block(ch, rows, cols, CONTENT_NOISY));
    begin
      dec_job close;
      close = make_marker(JOB_KIND_CLOSE, ch);
      queue_job(close);
    end
  endtask

  task automatic phase_shapes();
    int shapes[20][2] = '{
        '{4, 4},
        '{2, 8},
        '{8, 2},
        '{1, 16},
        '{16, 1},
        '{16, 16},
        '{3, 6},
        '{5, 7},
        '{5, 10},
        '{6, 11},
        '{3, 11},
        '{7, 7},
        '{5, 13},
        '{9, 9},
        '{4, 8},
        '{3, 16},
        '{15, 15},
        '{16, 15},
        '{15, 16},
        '{12, 13}
    };
    for (int index = 0; index < 20; index++) begin
      burst(index % NUM_CH, shapes[index][0], shapes[index][1], CONTENT_CLEAN);
    end
    for (int size = 1; size <= 16; size++) begin
      burst((3 * size) % NUM_CH, 16, size, CONTENT_CLEAN);
      burst((5 * size + 1) % NUM_CH, size, 16, CONTENT_CLEAN);
    end
    wait_idle();
  endtask

  task automatic phase_content();
    content_e kinds[] = '{
        CONTENT_ZERO,
        CONTENT_ALL_ERASED,
        CONTENT_EXTREME,
        CONTENT_RANDOM,
        CONTENT_ERASED,
        CONTENT_NOISY
    };
    int rows;
    int cols;
    foreach (kinds[kind]) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        random_shape(rows, cols);
        if (repeat_index == 0) begin
          rows = 16;
          cols = 16;
        end else if (repeat_index == 1) begin
          rows = 1;
          cols = 16;
        end
        queue_job(make_marker(JOB_KIND_OPEN, repeat_index));
        queue_job(make_block(repeat_index, rows, cols, kinds[kind]));
        queue_job(make_marker(JOB_KIND_CLOSE, repeat_index));
      end
    end
    wait_idle();
  endtask

  // Every channel ends a 256-step block at once; the drain must fit the budget.
  task automatic phase_burst();
    int start_cycle;
    int drain;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      queue_job(make_block(ch, 16, 16, CONTENT_NOISY));
    end
    flush_now   = 1'b1;
    start_cycle = cycle;
    wait_idle();
    drain = cycle - start_cycle;
    flush_now = 1'b0;
    $display("tb_dec: %0d blocks of 256 drained in %0d cycles (%0d a block, budget %0d)", NUM_CH,
             drain, drain / NUM_CH, BLOCK_CYCLES);
    // The budget holds for the real sink, which is always ready.
    if (!sink_stall && drain > NUM_CH * BLOCK_CYCLES) begin
      fail($sformatf("burst drain %0d cycles over %0d", drain, NUM_CH * BLOCK_CYCLES));
    end
  endtask

  // Random jobs from every channel, back to back or with gaps.
  task automatic phase_random(int jobs, bit back_to_back);
    int rows;
    int cols;
    int ch;
    int choice;
    flush_now = back_to_back;
    for (int index = 0; index < jobs; index++) begin
      ch     = $urandom_range(NUM_CH - 1, 0);
      choice = $urandom_range(99, 0);
      if (choice < 45) begin
        random_shape(rows, cols);
        if ($urandom_range(3, 0) == 0) begin
          rows = 16;
          cols = $urandom_range(16, 1);
        end
        queue_job(make_block(ch, rows, cols, content_e'($urandom_range(int'(CONTENT_RANDOM), 0))));
      end else if (choice < 60) begin
        queue_job(make_marker(JOB_KIND_OPEN, ch));
      end else if (choice < 75) begin
        queue_job(make_marker(JOB_KIND_CLOSE, ch));
      end else if (choice < 88) begin
        queue_job(make_marker(JOB_KIND_APPLY, ch));
      end else begin
        // Flush behind a block of the same channel, the marker follows its traceback.
        random_shape(rows, cols);
        queue_job(make_block(ch, rows, cols, CONTENT_NOISY));
        queue_job(make_marker(JOB_KIND_CLOSE, ch));
        queue_job(make_marker(JOB_KIND_APPLY, ch));
      end
    end
    wait_idle();
    flush_now = 1'b0;
  endtask

  // Reset in mid-traffic, then a job in the first cycle after reset.
  task automatic phase_reset(int rounds);
    int rows;
    int cols;
    for (int round = 0; round < rounds; round++) begin
      for (int index = 0; index < 12; index++) begin
        random_shape(rows, cols);
        queue_job(make_block($urandom_range(NUM_CH - 1, 0), rows, cols, CONTENT_NOISY));
        queue_job(make_marker(JOB_KIND_APPLY, $urandom_range(NUM_CH - 1, 0)));
      end
      flush_now = 1'b1;
      repeat ($urandom_range(1500, 20)) @(posedge clk);
      flush_now = 1'b0;
      apply_reset($urandom_range(5, 1));
      first_after_reset = 1'b1;
      queue_job(make_block(round % NUM_CH, 4, 4, CONTENT_CLEAN));
      queue_job(make_marker(JOB_KIND_CLOSE, round % NUM_CH));
      wait_idle();
    end
  endtask

  // POWER-UP STATE
  // The path metrics have no reset and are loaded at the first step of every block. These
  // power-up values sit within 1,024 of the 20-bit limits, with the metric pipeline idle so
  // that they stay until the first block.
  localparam int unsigned LOW_STATE = 15;
  localparam int unsigned HIGH_STATE = 7;
  localparam logic signed [PM_W-1:0] LOW_METRIC = -PM_W'(523372);
  localparam logic signed [PM_W-1:0] HIGH_METRIC = PM_W'(524000);

  // Each force is released at once, so that the flop keeps the value until its next load.
  task automatic set_powerup_metrics();
    force u_dut.u_acs.product_valid = 1'b0;
    force u_dut.u_acs.metric_valid = 1'b0;
    force u_dut.u_acs.path_metric[LOW_STATE] = LOW_METRIC;
    force u_dut.u_acs.path_metric[HIGH_STATE] = HIGH_METRIC;
    release u_dut.u_acs.product_valid;
    release u_dut.u_acs.metric_valid;
    release u_dut.u_acs.path_metric[LOW_STATE];
    release u_dut.u_acs.path_metric[HIGH_STATE];
  endtask

  function automatic void check_powerup_metrics();
    if (u_dut.u_acs.path_metric[LOW_STATE] != LOW_METRIC
        || u_dut.u_acs.path_metric[HIGH_STATE] != HIGH_METRIC) begin
      fail($sformatf(
           "power-up metrics %0d and %0d not held until reset ends",
           u_dut.u_acs.path_metric[LOW_STATE],
           u_dut.u_acs.path_metric[HIGH_STATE]
           ));
    end
  endfunction

  // Power-up metrics near the limits, then bursts of every content.
  task automatic case_powerup_metric();
    for (int ch = 0; ch < 4; ch++) begin
      burst(ch, 16, 16, CONTENT_CLEAN);
    end
    phase_random(60, 1'b1);
  endtask

  initial begin
    int    seed;
    string vector_dir;
    string case_name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    $display("tb_dec: NUM_CH %0d seed %0d sink %s", NUM_CH, seed, $test$plusargs("DEC_SINK_STALL")
             ? "stalls" : "always ready");
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if (case_name == "powerup_metric") set_powerup_metrics();

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    first_after_reset = 1'b1;

    if (case_name != "") begin
      @(posedge clk);
      case (case_name)
        "powerup_metric": begin
          check_powerup_metrics();
          case_powerup_metric();
        end
        default: fail($sformatf("no case named %s", case_name));
      endcase
      finish_run();
    end

    if ($value$plusargs("VECTORS=%s", vector_dir)) begin
      use_vectors = 1'b1;
      load_vectors(vector_dir);
      flush_now = $test$plusargs("BACK_TO_BACK");
      wait_idle();
      if (model_items.size() != 0) begin
        fail($sformatf("%0d expected items never produced", model_items.size()));
      end
      finish_run();
    end

    queue_job(make_marker(JOB_KIND_OPEN, 0));
    phase_shapes();
    phase_content();
    phase_burst();
    phase_random(400, 1'b1);
    phase_random(200, 1'b0);
    phase_reset(4);
    phase_random(100, 1'b1);

    finish_run();
  end

  task automatic finish_run();
    $display("tb_dec: %0d jobs, %0d blocks (%0d clean), %0d items, %0d PAY, %0d mismatch flags",
             jobs_sent, blocks_sent, clean_blocks, items_checked, pay_checked, mismatches_seen);
    $display("tb_dec: %0d resets, longest job latency %0d cycles", resets_done, max_latency);
    if (errors != 0 || pay_checked == 0) begin
      $fatal(1, "tb_dec: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask

endmodule

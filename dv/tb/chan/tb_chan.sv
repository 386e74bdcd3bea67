// Channelizer testbench against the behavioural model and the bit-exact model's vectors.
module tb_chan
  import rdm_pkg::*;
  import tb_chan_ref_pkg::*;
#(
    parameter int NUM_CH = 48,
    parameter int BUDGET = 96
);

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int DRAIN_CYCLES = 60_000;

  // CLOCK AND DUT
  logic        clk = 1'b0;
  logic        rst_n;
  logic        s_axis_tvalid;
  logic [31:0] s_axis_tdata;
  logic        overflow;
  rdm_overflow_if overflow_flags ();

  assign overflow = overflow_flags.chan_flag;

  always #5 clk = ~clk;

  rdm_sched_if #(.NUM_CH(NUM_CH)) sched ();
  rdm_coef_if coef ();
  rdm_chan_pwr_if out ();

  rdm_chan #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .sched        (sched),
      .coef         (coef),
      .out          (out),
      .overflow     (overflow_flags.chan)
  );

  // SCOREBOARD STATE
  chan_ref model;
  int      errors;
  int      checks_out;
  int      checks_mix;
  int      checks_cic;
  longint  cycle;
  int      overruns;
  int      accepted;
  int      injections_seen;
  int      peak_level;
  longint  accept_cycle    [65536];
  longint  worst_latency;
  int      saturated;
  bit      file_mode;
  bit      allow_overrun;
  string   case_name;

  item_t   file_out[NUM_CH][$];
  triple_t file_mix[NUM_CH][$];
  triple_t file_cic[NUM_CH][$];

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) begin
      $error("[%0s] cycle %0d: %0s", case_name, cycle, text);
    end
  endfunction

  // CONTROL MODEL
  event_t              events       [     $];
  int                  event_next;
  logic   [      31:0] sample_count;
  logic   [NUM_CH-1:0] active_en;
  logic   [NUM_CH-1:0] inject_due;
  logic   [NUM_CH-1:0] inject_flush;
  logic   [NUM_CH-1:0] pend_en;
  rate_e               pend_rate    [NUM_CH];
  logic   [       2:0] pend_bank    [NUM_CH];
  logic   [      31:0] pend_freq    [NUM_CH];
  int                  sent_i       [     $];
  int                  sent_q       [     $];

  assign sched.sample_count = sample_count;
  assign sched.active_en    = active_en;
  assign sched.inject_due   = inject_due;
  assign sched.inject_flush = inject_flush;
  assign sched.pend_en      = pend_en;
  assign sched.pend_rate    = pend_rate;
  assign sched.pend_bank    = pend_bank;
  assign sched.pend_freq    = pend_freq;

  always @(posedge clk) begin
    logic   [NUM_CH-1:0] active_next;
    logic   [NUM_CH-1:0] due_next;
    logic   [NUM_CH-1:0] flush_next;
    event_t              due_event   [NUM_CH];
    bit                  due_here    [NUM_CH];
    int                  n;
    int                  in_i;
    int                  in_q;
    int                  ch;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    if (!rst_n) begin
      sample_count <= '0;
      active_en    <= '0;
      inject_due   <= '0;
      inject_flush <= '0;
    end else begin
      active_next = active_en;
      due_next    = inject_due;
      flush_next  = inject_flush;

      if (sched.inject_valid) begin
        ch = int'(sched.inject_ch);
        injections_seen++;
        if (ch >= NUM_CH || !inject_due[ch]) begin
          fail($sformatf("marker issued for channel %0d with no injection due", ch));
        end else begin
          active_next[ch] = pend_en[ch];
          due_next[ch]    = 1'b0;
        end
      end

      if (sched.sample_valid && sched.overrun) begin
        fail("sample accepted and overrun in one cycle");
      end

      if (sched.overrun) begin
        overruns++;
        if (!allow_overrun) begin
          fail("input overrun at a legal spacing");
        end
        if (sent_i.size() == 0) begin
          fail("overrun with no sample sent");
        end else begin
          void'(sent_i.pop_front());
          void'(sent_q.pop_front());
        end
      end

      if (sched.sample_valid) begin
        n = int'(sample_count);
        sample_count <= sample_count + 1;
        accept_cycle[n&'hFFFF] = cycle;
        accepted++;
        if (sent_i.size() == 0) begin
          fail("sample accepted with no sample sent");
          in_i = 0;
          in_q = 0;
        end else begin
          in_i = sent_i.pop_front();
          in_q = sent_q.pop_front();
        end

        for (int c = 0; c < NUM_CH; c++) begin
          due_here[c] = 1'b0;
        end
        while (event_next < events.size() && events[event_next].sample == n) begin
          ch             = events[event_next].ch;
          due_here[ch]   = 1'b1;
          due_event[ch]  = events[event_next];
          due_next[ch]   = 1'b1;
          flush_next[ch] = events[event_next].flush;
          pend_en[ch]   <= events[event_next].en;
          pend_rate[ch] <= rate_e'(events[event_next].rate);
          pend_bank[ch] <= 3'(events[event_next].bank);
          pend_freq[ch] <= events[event_next].freq;
          event_next++;
        end

        for (int c = 0; c < NUM_CH; c++) begin
          if (model.en[c] != active_next[c]) begin
            fail($sformatf("channel %0d enable is %0d, expected %0d", c, active_next[c], model.en[c]
                 ));
          end
          if (model.en[c] || due_here[c]) begin
            model.slot(n, in_i, in_q, c, due_here[c], due_event[c]);
          end
        end
      end

      active_en    <= active_next;
      inject_due   <= due_next;
      inject_flush <= flush_next;
    end
  end

  // SINK
  int   ready_percent;
  logic sink_ready;

  assign out.ready = sink_ready;

  always @(posedge clk) begin
    sink_ready <= $urandom_range(99) < ready_percent;
  end

  // MONITORS
  // The compare functions return a message, empty on a match, so they touch no module state.
  function automatic string compare_triple(string what, int ch, ref triple_t expected[$],
                                           input int stamp, input int i, input int q);
    triple_t want;
    if (expected.size() == 0) begin
      return $sformatf("%0s ch %0d: unexpected stamp %0d (%0d, %0d)", what, ch, stamp, i, q);
    end
    want = expected.pop_front();
    if (want.stamp != stamp || want.i != i || want.q != q) begin
      return $sformatf(
          "%0s ch %0d: got stamp %0d (%0d, %0d), expected stamp %0d (%0d, %0d)",
          what,
          ch,
          stamp,
          i,
          q,
          want.stamp,
          want.i,
          want.q
      );
    end
    return "";
  endfunction

  function automatic string compare_item(string what, int ch, ref item_t expected[$],
                                         input item_t got, input bit check_flush);
    item_t want;
    if (expected.size() == 0) begin
      return $sformatf("%0s ch %0d: unexpected item kind %0d stamp %0d", what, ch, got.apply,
                       got.stamp);
    end
    want = expected.pop_front();
    if (want.apply != got.apply || want.stamp != got.stamp || want.i != got.i || want.q != got.q
        || (check_flush && want.flush != got.flush)) begin
      return {
        $sformatf(
            "%0s ch %0d: got kind %0d flush %0d stamp %0d (%0d, %0d), ",
            what,
            ch,
            got.apply,
            got.flush,
            got.stamp,
            got.i,
            got.q
        ),
        $sformatf(
            "expected kind %0d flush %0d stamp %0d (%0d, %0d)",
            want.apply,
            want.flush,
            want.stamp,
            want.i,
            want.q
        )
      };
    end
    return "";
  endfunction

  function automatic void report(string message);
    if (message != "") begin
      fail(message);
    end
  endfunction

  always @(posedge clk) begin
    item_t got;
    int    ch;
    if (rst_n) begin
      if (out.valid && out.ready) begin
        ch        = int'(out.hdr.ch);
        got.apply = out.hdr.kind == KIND_APPLY;
        got.flush = out.hdr.flush;
        got.stamp = int'(out.hdr.stamp);
        got.i     = int'(out.i);
        got.q     = int'(out.q);
        checks_out++;
        if (!got.apply && (got.i == 32767 || got.i == -32768 || got.q == 32767 || got.q == -32768))
        begin
          saturated++;
        end
        if (cycle - accept_cycle[got.stamp] > worst_latency) begin
          worst_latency = cycle - accept_cycle[got.stamp];
        end
        if (ch >= NUM_CH) begin
          fail($sformatf("output item for channel %0d", ch));
        end else begin
          report(compare_item("out", ch, model.out_exp[ch], got, 1'b1));
          if (file_mode) begin
            report(compare_item("out file", ch, file_out[ch], got, 1'b0));
          end
        end
      end

      if (u_dut.u_slot.mix_valid && u_dut.u_slot.mix_fields.process) begin
        ch = int'(u_dut.u_slot.mix_fields.ch);
        checks_mix++;
        report(compare_triple(
               "mix",
               ch,
               model.mix_exp[ch],
               int'(u_dut.u_slot.mix_fields.stamp),
               int'(u_dut.u_slot.mix_i),
               int'(u_dut.u_slot.mix_q)
               ));
        if (file_mode) begin
          report(compare_triple(
                 "mix file",
                 ch,
                 file_mix[ch],
                 int'(u_dut.u_slot.mix_fields.stamp),
                 int'(u_dut.u_slot.mix_i),
                 int'(u_dut.u_slot.mix_q)
                 ));
        end
      end

      if (u_dut.u_slot.push && u_dut.u_slot.push_data) begin
        ch = int'(u_dut.u_slot.push_ch);
        checks_cic++;
        report(compare_triple(
               "cic",
               ch,
               model.cic_exp[ch],
               int'(u_dut.u_slot.push_stamp),
               int'(u_dut.u_slot.push_i),
               int'(u_dut.u_slot.push_q)
               ));
        if (file_mode) begin
          report(compare_triple(
                 "cic file",
                 ch,
                 file_cic[ch],
                 int'(u_dut.u_slot.push_stamp),
                 int'(u_dut.u_slot.push_i),
                 int'(u_dut.u_slot.push_q)
                 ));
        end
      end

      if (int'(u_dut.queue_level) > peak_level) begin
        peak_level = int'(u_dut.queue_level);
      end

      if (overflow) begin
        fail("overflow");
      end
    end
  end

  // COEFFICIENT HOST
  int coef_waits;
  int coef_busy_waits;

  initial begin
    coef.req   = 1'b0;
    coef.write = 1'b0;
    coef.bank  = '0;
    coef.tap   = '0;
    coef.wdata = '0;
  end

  task automatic coef_access(input bit write, input int bank, input int tap, input int value,
                             output int read_value);
    int latency;
    bit fir_busy;
    coef.req   <= 1'b1;
    coef.write <= write;
    coef.bank  <= 3'(bank);
    coef.tap   <= 8'(tap);
    coef.wdata <= 18'(value);
    latency  = 0;
    fir_busy = 1'b0;
    do begin
      @(posedge clk);
      latency++;
      fir_busy |= u_dut.coef_read;
      if (latency > 300) begin
        fail("coefficient access never acknowledged");
        break;
      end
    end while (!coef.ack);
    read_value = int'(coef.rdata);
    coef.req <= 1'b0;
    @(posedge clk);
    if (write && latency > 1) begin
      coef_waits++;
      if (fir_busy) begin
        coef_busy_waits++;
      end
    end
  endtask

  task automatic coef_write(int bank, int tap, int value);
    int unused;
    coef_access(1'b1, bank, tap, value, unused);
    model.coef[bank][tap] = value;
  endtask

  task automatic coef_check(int bank, int tap);
    int value;
    coef_access(1'b0, bank, tap, 0, value);
    if (value != model.coef[bank][tap]) begin
      fail($sformatf(
           "coefficient %0d/%0d reads %0d, wrote %0d", bank, tap, value, model.coef[bank][tap]));
    end
  endtask

  // STIMULUS
  int  input_i                                             [$];
  int  input_q                                             [$];
  int  tone_step;
  real tone_phase;
  bit  full_scale;  // every input sample is (32767, 32767)

  function automatic int clip16(real value);
    if (value > 32767.0) return 32767;
    if (value < -32768.0) return -32768;
    return int'(value);
  endfunction

  function automatic void next_sample(int index, output int i, output int q);
    real angle;
    if (file_mode) begin
      i = input_i[index];
      q = input_q[index];
      return;
    end
    if (full_scale) begin
      i = 32767;
      q = 32767;
      return;
    end
    if (index % 997 < 24) begin
      i = ($urandom_range(1)) ? 32767 : -32768;
      q = ($urandom_range(1)) ? 32767 : -32768;
      return;
    end
    angle = 6.283185307179586 * real'(index % 65536) * real'(tone_step) / 65536.0;
    i = clip16(
        9000.0 * $cos(
            angle
        ) + 7000.0 * $cos(
            0.37 * angle + 1.0
        ) + real'($urandom_range(
            4000)) - 2000.0
    );
    q = clip16(
        9000.0 * $sin(
            angle
        ) - 7000.0 * $sin(
            0.37 * angle + 1.0
        ) + real'($urandom_range(
            4000)) - 2000.0
    );
  endfunction

  task automatic apply_reset(int length);
    rst_n         <= 1'b0;
    s_axis_tvalid <= 1'b0;
    repeat (length) @(posedge clk);
    model.reset();
    for (int ch = 0; ch < NUM_CH; ch++) begin
      file_out[ch].delete();
      file_mix[ch].delete();
      file_cic[ch].delete();
    end
    sent_i.delete();
    sent_q.delete();
    events.delete();
    event_next = 0;
    rst_n <= 1'b1;
  endtask

  task automatic send_samples(int total, int spacing);
    int index;
    int i;
    int q;
    index = 0;
    while (accepted + sent_i.size() < total) begin
      next_sample(file_mode ? accepted + sent_i.size() : index, i, q);
      sent_i.push_back(i);
      sent_q.push_back(q);
      s_axis_tvalid <= 1'b1;
      s_axis_tdata  <= {16'(q), 16'(i)};
      index++;
      @(posedge clk);
      s_axis_tvalid <= 1'b0;
      repeat (spacing - 1) @(posedge clk);
    end
  endtask

  task automatic drain();
    int waited;
    waited = 0;
    while ((model.pending() != 0 || file_pending() != 0) && waited < DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (200) @(posedge clk);
    if (model.pending() != 0 || file_pending() != 0) begin
      fail($sformatf("%0d model and %0d file items never arrived", model.pending(), file_pending()
           ));
    end
  endtask

  function automatic int file_pending();
    int total = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      total += file_out[ch].size() + file_mix[ch].size() + file_cic[ch].size();
    end
    return total;
  endfunction

  function automatic void add_event(int sample, int ch, bit en, int rate, int bank, real hertz,
                                    bit flush);
    event_t ev;
    ev.sample = sample;
    ev.ch     = ch;
    ev.en     = en;
    ev.rate   = rate;
    ev.bank   = bank;
    ev.freq   = 32'(longint'(hertz * 4294967296.0 / 614400.0));
    ev.flush  = flush;
    events.push_back(ev);
  endfunction

  function automatic void sort_events();
    events.sort() with (item.sample * 64 + item.ch);
  endfunction

  function automatic int spacing_for(int sweep, int unit_sum);
    int by_budget;
    by_budget = (100 * unit_sum + BUDGET - 1) / BUDGET;
    return (sweep + 16 > by_budget) ? sweep + 16 : by_budget;
  endfunction

  task automatic start_case(string name, int ready);
    case_name     = name;
    ready_percent = ready;
    allow_overrun = 1'b0;
    overruns      = 0;
    accepted      = 0;
    peak_level    = 0;
    worst_latency = 0;
    tone_step     = $urandom_range(3000) + 100;
    full_scale    = 1'b0;
    apply_reset(4);
  endtask

  task automatic finish_case();
    drain();
    $display("[%0s] samples %0d, overruns %0d, queue peak %0d, latency %0d cycles", case_name,
             accepted, overruns, peak_level, worst_latency);
    $display("[%0s] checks out %0d mix %0d cic %0d, errors %0d", case_name, checks_out, checks_mix,
             checks_cic, errors);
  endtask

  // COEFFICIENT SETS
  task automatic load_random_banks();
    for (int bank = 0; bank < 8; bank++) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        if (bank == 3) begin
          coef_write(bank, tap, 90000 + int'($urandom_range(40000)));
        end else begin
          coef_write(bank, tap, int'($urandom_range(16383)) - 8192);
        end
      end
    end
  endtask

  // VECTOR FILES
  function automatic bit read_numbers(int fd, output longint values[$]);
    string  line;
    longint value;
    int     position;
    int     code;
    values.delete();
    while (!$feof(
        fd
    )) begin
      line = "";
      code = $fgets(line, fd);
      if (code == 0) break;
      if (line.len() == 0 || line.substr(0, 0) == "#" || line == "\n") continue;
      position = 0;
      while (position < line.len()) begin
        string token;
        token = "";
        while (position < line.len() && (line[position] == " " || line[position] == "\n"))
        position++;
        while (position < line.len() && line[position] != " " && line[position] != "\n") begin
          token = {token, string'(line[position])};
          position++;
        end
        if (token.len() > 0) begin
          code = $sscanf(token, "%d", value);
          values.push_back(value);
        end
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int open_vector(string directory, string name, bit required);
    int fd;
    fd = $fopen({directory, "/", name}, "r");
    if (fd == 0 && required) begin
      fail($sformatf("cannot open %0s/%0s", directory, name));
    end
    return fd;
  endfunction

  task automatic run_vectors(string directory);
    longint values  [$];
    int     fd;
    int     spacing;
    event_t ev;
    int     total;
    int     unused;

    file_mode = 1'b1;
    start_case({"vectors ", directory}, 70);

    fd = open_vector(directory, "coef.txt", 1'b1);
    if (fd == 0) return;
    while (read_numbers(
        fd, values
    )) begin
      coef_write(int'(values[0]), int'(values[1]), int'(values[2]));
    end
    $fclose(fd);

    fd = open_vector(directory, "spacing.txt", 1'b1);
    if (fd == 0) return;
    void'(read_numbers(fd, values));
    spacing = int'(values[0]);
    $fclose(fd);

    fd = open_vector(directory, "events.txt", 1'b1);
    if (fd == 0) return;
    while (read_numbers(
        fd, values
    )) begin
      ev.sample = int'(values[0]);
      ev.ch     = int'(values[1]);
      ev.en     = values[2] != 0;
      ev.rate   = int'(values[3]);
      ev.bank   = int'(values[4]);
      ev.freq   = 32'(values[5]);
      ev.flush  = values[6] != 0;
      events.push_back(ev);
    end
    $fclose(fd);
    sort_events();

    input_i.delete();
    input_q.delete();
    fd = open_vector(directory, "input.txt", 1'b1);
    if (fd == 0) return;
    while (read_numbers(
        fd, values
    )) begin
      input_i.push_back(int'(values[0]));
      input_q.push_back(int'(values[1]));
    end
    $fclose(fd);
    total = input_i.size();

    for (int ch = 0; ch < NUM_CH; ch++) begin
      fd = open_vector(directory, $sformatf("out_%0d.txt", ch), 1'b0);
      if (fd != 0) begin
        while (read_numbers(
            fd, values
        )) begin
          file_out[ch].push_back('{values[0] != 0, 1'b0, int'(values[1]), int'(values[2]),
                                 int'(values[3])});
        end
        $fclose(fd);
      end
      fd = open_vector(directory, $sformatf("mix_%0d.txt", ch), 1'b0);
      if (fd != 0) begin
        while (read_numbers(
            fd, values
        )) begin
          file_mix[ch].push_back('{int'(values[0]) & 'hFFFF, int'(values[1]), int'(values[2])});
        end
        $fclose(fd);
      end
      fd = open_vector(directory, $sformatf("cic_%0d.txt", ch), 1'b0);
      if (fd != 0) begin
        while (read_numbers(
            fd, values
        )) begin
          file_cic[ch].push_back('{int'(values[0]) & 'hFFFF, int'(values[1]), int'(values[2])});
        end
        $fclose(fd);
      end
    end

    $display("[%0s] %0d samples at spacing %0d, %0d events", case_name, total, spacing,
             events.size());
    if (file_pending() == 0) begin
      fail("vector case has no expected items");
    end
    send_samples(total, spacing);
    finish_case();
    coef_check(0, 0);
    file_mode = 1'b0;
    unused    = 0;
  endtask

  // DIRECTED AND RANDOM CASES
  real hz[NUM_CH];

  task automatic case_rates();
    start_case("rates", 100);
    add_event(0, 0, 1'b1, 0, 0, 12000.0, 1'b0);
    add_event(1, 1, 1'b1, 1, 1, -60000.0, 1'b0);
    add_event(2, 2, 1'b1, 2, 2, 150000.0, 1'b0);
    add_event(3, 3, 1'b1, 2, 3, real'(tone_step) * 614400.0 / 65536.0, 1'b0);
    add_event(3, 47, 1'b1, 1, 2, 300000.0, 1'b0);
    sort_events();
    saturated = 0;
    send_samples(2500, spacing_for(5, 13));
    finish_case();
    $display("[%0s] %0d saturated outputs", case_name, saturated);
    if (saturated == 0) begin
      fail("no FIR output reached saturation");
    end
  endtask

  // With every sink cycle ready, the last output of an aligned sweep at 2,400 sym/s may be at most
  // 66·NUM_CH + 47 cycles behind its sample, the channelizer's share of the D_APPLY budget.
  task automatic case_aligned(int rate, int samples, int ready);
    int bound;
    start_case($sformatf("aligned rate %0d", rate), ready);
    for (int ch = 0; ch < NUM_CH; ch++) begin
      add_event(5, ch, 1'b1, rate, rate, -280000.0 + 11700.0 * ch, 1'b0);
    end
    sort_events();
    send_samples(samples, spacing_for(NUM_CH, NUM_CH * units_of(rate)));
    finish_case();
    bound = 66 * NUM_CH + 47;
    if (rate == 0 && ready == 100 && worst_latency > bound) begin
      fail($sformatf("latency %0d cycles exceeds %0d", worst_latency, bound));
    end
  endtask

  task automatic case_live();
    start_case("live apply", 60);
    add_event(10, 5, 1'b1, 2, 2, 40000.0, 1'b0);
    add_event(10, 7, 1'b1, 1, 1, -40000.0, 1'b0);
    add_event(500, 6, 1'b0, 1, 1, 5000.0, 1'b1);
    add_event(700, 5, 1'b1, 2, 2, 41000.0, 1'b0);
    add_event(700, 7, 1'b1, 0, 0, -38000.0, 1'b0);
    add_event(1303, 5, 1'b1, 1, 1, 40500.0, 1'b1);
    add_event(1900, 5, 1'b0, 1, 1, 0.0, 1'b1);
    add_event(2300, 5, 1'b1, 2, 3, -70000.0, 1'b0);
    add_event(2301, 6, 1'b1, 2, 2, 70000.0, 1'b0);
    sort_events();
    send_samples(2900, spacing_for(4, 10));
    finish_case();
  endtask

  task automatic case_coef();
    int written[64];
    start_case("coefficients under traffic", 80);
    for (int ch = 0; ch < 4; ch++) begin
      add_event(ch, ch, 1'b1, 2, ch, 20000.0 * ch - 30000.0, 1'b0);
    end
    add_event(1200, 0, 1'b1, 2, 5, -30000.0, 1'b0);
    sort_events();
    coef_waits      = 0;
    coef_busy_waits = 0;
    fork
      send_samples(2000, spacing_for(4, 16));
      begin
        repeat (3000) @(posedge clk);
        for (int tap = 0; tap < TAPS; tap++) begin
          coef_write(5, tap, int'($urandom_range(16383)) - 8192);
          coef_write(6, tap, int'($urandom_range(262143)) - 131072);
        end
        for (int tap = 0; tap < TAPS; tap++) begin
          coef_check(5, tap);
          coef_check(6, tap);
        end
      end
    join
    finish_case();
    $display("[%0s] %0d writes waited, %0d of them behind FIR reads", case_name, coef_waits,
             coef_busy_waits);
    if (coef_busy_waits == 0) begin
      fail("no coefficient write waited for the FIR");
    end
  endtask

  task automatic case_overrun();
    start_case("overrun", 70);
    allow_overrun = 1'b1;
    add_event(0, 0, 1'b1, 2, 2, 33000.0, 1'b0);
    add_event(0, 1, 1'b1, 1, 1, -33000.0, 1'b0);
    add_event(400, 1, 1'b1, 2, 3, -31000.0, 1'b1);
    sort_events();
    send_samples(2500, 4);
    finish_case();
    if (overruns == 0) begin
      fail("no overrun at a spacing below the sweep");
    end
  endtask

  task automatic case_reset();
    int value;
    start_case("reset in traffic", 50);
    add_event(0, 3, 1'b1, 2, 2, 10000.0, 1'b0);
    add_event(0, 9, 1'b1, 0, 0, -10000.0, 1'b0);
    sort_events();
    fork
      begin
        send_samples(900, 21);
      end
      begin
        repeat (900 * 21 / 2) @(posedge clk);
      end
    join_any
    disable fork;

    // Reset mid-traffic, then a sample and a coefficient read in the first cycle after it.
    apply_reset(2);
    accepted = 0;
    add_event(3, 3, 1'b1, 1, 1, 12000.0, 1'b0);
    sort_events();
    fork
      send_samples(800, 21);
      coef_check(2, 17);
    join
    finish_case();
  endtask

  task automatic case_random(int seed_case);
    int unit_sum;
    int sweep;
    int ch;
    int rate;
    int sample;
    bit on[NUM_CH];
    int on_rate[NUM_CH];
    int count;
    start_case($sformatf("random %0d", seed_case), 40 + $urandom_range(60));
    unit_sum = 0;
    sweep    = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      on[c] = 1'b0;
    end
    count  = 6 + $urandom_range(20);
    sample = 0;
    for (int k = 0; k < count; k++) begin
      ch     = $urandom_range(NUM_CH - 1);
      rate   = $urandom_range(2);
      sample = sample + $urandom_range(150);
      if (!on[ch] && unit_sum + units_of(rate) <= 40) begin
        on[ch]      = 1'b1;
        on_rate[ch] = rate;
        unit_sum += units_of(rate);
        add_event(sample, ch, 1'b1, rate, $urandom_range(7), real'($urandom_range(600000
                  )) - 300000.0, $urandom_range(1));
      end else if (on[ch]) begin
        if ($urandom_range(3) == 0) begin
          on[ch] = 1'b0;
          unit_sum -= units_of(on_rate[ch]);
          add_event(sample, ch, 1'b0, rate, 0, 0.0, 1'b1);
        end else if (units_of(rate) <= units_of(on_rate[ch])) begin
          unit_sum += units_of(rate) - units_of(on_rate[ch]);
          on_rate[ch] = rate;
          add_event(sample, ch, 1'b1, rate, $urandom_range(7), real'($urandom_range(600000
                    )) - 300000.0, $urandom_range(1));
        end
      end
    end
    sweep = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      sweep += on[c];
    end
    sort_events();
    // drop a second event of one channel on one sample, which control never produces
    for (int k = events.size() - 1; k > 0; k--) begin
      if (events[k].sample == events[k-1].sample && events[k].ch == events[k-1].ch) begin
        events.delete(k);
      end
    end
    send_samples(sample + 1500, spacing_for(count + 1, 40));
    finish_case();
  endtask

  // BANK REUSE AFTER A FLUSH
  // Channel 0 runs at 9,600 sym/s on bank 2 and is flushed onto bank 5 at a sample that completes
  // an FIR output. Control keeps bank 2 locked until the marker retires, which is after the marker
  // leaves the channelizer, so the bench writes bank 2 from the cycle the marker leaves. Outputs of
  // samples before the marker must keep the taps they were computed under.
  task automatic case_bank_reuse_after_flush();
    start_case("bank reuse after flush", 100);
    add_event(0, 0, 1'b1, 2, 2, 30000.0, 1'b0);
    add_event(640, 0, 1'b1, 2, 5, 30000.0, 1'b1);
    sort_events();
    fork
      send_samples(900, spacing_for(1, 4));
      begin
        do
        @(posedge clk);
        while (!(out.valid && out.ready && out.hdr.kind == KIND_APPLY && out.hdr.ch == '0 &&
                 sample_count > 600));
        for (int tap = 0; tap < 64; tap++) begin
          coef_write(2, tap, 131071 - 4096 * (tap % 8));
        end
      end
    join
    finish_case();
  endtask

  // FULL-SCALE ACCUMULATOR
  // Channel 0 turns 1/8 of a turn a sample until sample 1001, where a commit that keeps its
  // phase sets the frequency to zero with the NCO at 1/8 turn. A full-scale input on both rails
  // then lands on the I rail alone, and with every tap at +131,071 the 256-tap sum passes 2^39,
  // where a 40-bit accumulator would wrap.
  task automatic case_full_scale();
    start_case("full-scale accumulator", 100);
    full_scale = 1'b1;
    for (int tap = 0; tap < TAPS; tap++) begin
      coef_write(4, tap, 131071);
    end
    add_event(0, 0, 1'b1, 0, 4, 76800.0, 1'b0);
    add_event(1001, 0, 1'b1, 0, 4, 0.0, 1'b0);
    add_event(1001, 9, 1'b1, 2, 4, 0.0, 1'b0);
    sort_events();
    saturated = 0;
    send_samples(3300, spacing_for(2, 5));
    finish_case();
    $display("[%0s] peak accumulator %0d, %0d saturated outputs", case_name, model.peak_acc,
             saturated);
    if (model.peak_acc < (longint'(1) << 39)) begin
      fail("the accumulator never passed 2^39");
    end
    for (int tap = 0; tap < TAPS; tap++) begin
      coef_write(4, tap, int'($urandom_range(16383)) - 8192);
    end
  endtask

  // RATE CHANGE ON A LIVE CHANNEL
  // Channel 4 goes from 256 taps to 64, then 128, then back to 256 on one bank. The first commit
  // lands on a sample whose CIC output starts a 256-tap job, so the marker follows that job.
  task automatic case_rate_change();
    start_case("rate change", 80);
    add_event(0, 4, 1'b1, 0, 1, 21000.0, 1'b0);
    add_event(0, 5, 1'b1, 0, 6, -26000.0, 1'b0);
    add_event(2304, 4, 1'b1, 2, 1, 21000.0, 1'b0);
    add_event(2900, 4, 1'b1, 1, 1, 22000.0, 1'b0);
    add_event(3701, 4, 1'b1, 0, 1, 21000.0, 1'b1);
    sort_events();
    send_samples(6000, spacing_for(2, 5));
    finish_case();
  endtask

  // BANK REUSE AFTER RELEASE
  // Channel 2 moves from bank 7 to bank 0. Control releases bank 7 once the marker retires, which
  // is after it leaves the channelizer, so the bench rewrites all 256 taps of bank 7 from that
  // cycle under traffic and then starts channel 3 on it.
  task automatic case_bank_release();
    start_case("bank reuse after release", 90);
    add_event(0, 2, 1'b1, 0, 7, 15000.0, 1'b0);
    add_event(1500, 2, 1'b1, 0, 0, 15000.0, 1'b0);
    sort_events();
    fork
      send_samples(5200, spacing_for(2, 2));
      begin
        do
        @(posedge clk);
        while (!(out.valid && out.ready && out.hdr.kind == KIND_APPLY && out.hdr.ch == 6'd2 &&
                 sample_count > 1000));
        for (int tap = 0; tap < TAPS; tap++) begin
          coef_write(7, tap, int'($urandom_range(65535)) - 32768);
        end
        add_event(int'(sample_count) + 2, 3, 1'b1, 0, 7, -15000.0, 1'b0);
        $display("[%0s] bank 7 rewritten, channel 3 starts at sample %0d", case_name,
                 int'(sample_count) + 2);
      end
    join
    finish_case();
  endtask

  // MAIN
  initial begin
    string directory;
    string case_only;
    int    seed;

    errors          = 0;
    cycle           = 0;
    checks_out      = 0;
    checks_mix      = 0;
    checks_cic      = 0;
    injections_seen = 0;
    file_mode       = 1'b0;
    ready_percent   = 100;
    rst_n           = 1'b0;
    s_axis_tvalid   = 1'b0;
    s_axis_tdata    = '0;
    model           = new();
    model.reset();
    case_name = "setup";

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_random_banks();
    for (int tap = 0; tap < TAPS; tap += 7) begin
      coef_check(tap % 8, tap);
    end

    if ($value$plusargs("case=%s", case_only)) begin
      case (case_only)
        "bank_reuse_after_flush": case_bank_reuse_after_flush();
        "full_scale": case_full_scale();
        "rate_change": case_rate_change();
        "bank_release": case_bank_release();
        "aligned": case_aligned(0, 2400, 100);
        default: fail($sformatf("no case named %s", case_only));
      endcase
    end else if ($value$plusargs("vectors=%s", directory)) begin
      run_vectors(directory);
    end else begin
      case_rates();
      case_live();
      case_coef();
      case_overrun();
      case_reset();
      case_rate_change();
      case_bank_release();
      case_aligned(0, 2400, 100);
      case_aligned(1, 700, 90);
      case_full_scale();
      for (int k = 0; k < 3; k++) begin
        case_random(k);
      end
    end

    if (checks_out == 0 || checks_mix == 0 || checks_cic == 0) begin
      fail("a monitor saw nothing");
    end
    if (errors == 0) begin
      $display("TEST PASSED (%0d output, %0d mixer and %0d CIC checks)", checks_out, checks_mix,
               checks_cic);
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule

// Apply handshake, shadow freeze and injection timing of the control unit, seen from its ports.
module rdm_ctrl_apply_chk #(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned IDX_W  = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    // verilator lint_off UNUSEDSIGNAL
    input logic [15:0] paddr,      // bits [1:0] are ignored
    // verilator lint_on UNUSEDSIGNAL
    input logic [31:0] pwdata,
    input logic        pready,
    input logic        pslverr,
    input logic [ 4:0] irq_status,

    // apply state and the command strobe of the sequencer
    input rdm_pkg::apply_state_e             state      [NUM_CH],
    input logic                              cmd_done,
    input logic                              store_write,
    input logic                  [IDX_W-1:0] store_ch,

    // channelizer side
    input logic              sample_valid,
    // verilator lint_off UNUSEDSIGNAL
    input logic [      31:0] sample_count,  // stamps are its low half
    // verilator lint_on UNUSEDSIGNAL
    input logic [NUM_CH-1:0] active_en,
    input logic [NUM_CH-1:0] inject_due,
    input logic              inject_valid,
    input logic [       5:0] inject_ch,

    // framer and output side
    input logic        report_valid,
    input logic [ 5:0] report_ch,
    input logic [15:0] report_stamp,
    input logic        retire_valid,
    input logic [ 5:0] retire_ch,

    // unit read ports of the shadow store: pwr, tim, frm
    input logic [2:0]       unit_gnt,
    input logic [2:0][ 5:0] unit_ch,
    input logic [2:0][ 3:0] unit_word,
    input logic [2:0]       unit_rvalid,
    input logic [2:0][31:0] unit_rdata
);

  import rdm_pkg::*;

  localparam int unsigned SET_WORDS = 12;  // shadow words the host can write
  localparam logic [13:0] COMMAND_WORD = 14'h0005;

  // WATCHED SHADOW WORDS
  // The proof follows one free channel and word, held constant by a register without reset. In
  // simulation every word of every channel is modelled.
`ifdef FORMAL
  localparam int unsigned MODEL_WORDS = 1;

  logic [IDX_W-1:0] watch_ch;
  logic [      3:0] watch_word;

  always_ff @(posedge clk) begin
    watch_ch   <= watch_ch;
    watch_word <= watch_word;
  end

  function automatic logic watched(logic [IDX_W-1:0] ch, logic [3:0] word);
    return (ch == watch_ch) && (word == watch_word) && (word < 4'(SET_WORDS));
  endfunction

  function automatic int unsigned model_index(logic [IDX_W-1:0] ch, logic [3:0] word);
    return 0;
  endfunction
`else
  localparam int unsigned MODEL_WORDS = NUM_CH * SET_WORDS;

  function automatic logic watched(logic [IDX_W-1:0] ch, logic [3:0] word);
    return (32'(ch) < NUM_CH) && (word < 4'(SET_WORDS));
  endfunction

  function automatic int unsigned model_index(logic [IDX_W-1:0] ch, logic [3:0] word);
    return 32'(ch) * SET_WORDS + 32'(word);
  endfunction
`endif

  // APB ACCESSES
  logic                      access_open;  // access phase started, not yet completed
  logic                      access_first;
  logic                      access_done;
  apply_state_e              start_state_q                                           [NUM_CH];
  apply_state_e              start_state                                             [NUM_CH];
  logic                      is_command;
  logic                      is_shadow;
  logic         [       5:0] shadow_ch;
  logic         [ IDX_W-1:0] shadow_idx;
  logic         [       3:0] shadow_word;
  logic                      write_ok;
  logic                      write_refused;
  logic         [NUM_CH-1:0] cmd_ok;  // accepted COMMAND of the channel completes
  logic                      cmd_flush;

  assign access_first = psel && penable && !access_open;
  assign access_done = psel && penable && pready;
  assign is_command = paddr[15:2] == COMMAND_WORD;
  assign cmd_flush = pwdata[9];
  assign shadow_ch = paddr[12:7];
  assign shadow_idx = shadow_ch[IDX_W-1:0];
  assign shadow_word = paddr[5:2];
  assign is_shadow     = (paddr[15:13] == 3'b010) && (32'(shadow_ch) < NUM_CH) && !paddr[6] &&
                         (shadow_word < 4'(SET_WORDS));
  assign write_ok = access_done && pwrite && !pslverr;
  assign write_refused = access_done && pwrite && pslverr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_open <= 1'b0;
    end else begin
      access_open <= psel && penable && !pready;
    end
    if (access_first) begin
      start_state_q <= state;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      start_state[ch] = access_first ? state[ch] : start_state_q[ch];
      cmd_ok[ch]      = write_ok && is_command && (pwdata[5:0] == 6'(ch));
    end
  end

  // SHADOW MODEL
  logic [           31:0] written_value   [MODEL_WORDS];
  logic [MODEL_WORDS-1:0] written_known;
  logic [           31:0] committed_value [MODEL_WORDS];
  logic [MODEL_WORDS-1:0] committed_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_known   <= '0;
      committed_known <= '0;
    end else begin
      if (write_ok && is_shadow && watched(shadow_idx, shadow_word)) begin
        written_value[model_index(shadow_idx, shadow_word)] <= pwdata;
        written_known[model_index(shadow_idx, shadow_word)] <= 1'b1;
      end
      for (int ch = 0; ch < NUM_CH; ch++) begin
        for (int word = 0; word < SET_WORDS; word++) begin
          if (cmd_ok[ch] && watched(IDX_W'(ch), 4'(word))) begin
            committed_value[model_index(
                IDX_W'(ch), 4'(word)
            )] <= written_value[model_index(
                IDX_W'(ch), 4'(word)
            )];
            committed_known[model_index(
                IDX_W'(ch), 4'(word)
            )] <= written_known[model_index(
                IDX_W'(ch), 4'(word)
            )];
          end
        end
      end
    end
  end

  // Read data returns two cycles after the grant on each unit port.
  logic [1:0][2:0] probe;
  int unsigned probe_index[2][3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      probe[0] <= '0;
      probe[1] <= '0;
    end else begin
      for (int unit = 0; unit < 3; unit++) begin
        probe[0][unit] <= unit_gnt[unit] && (32'(unit_ch[unit]) < NUM_CH) && watched(
            unit_ch[unit][IDX_W-1:0], unit_word[unit]
        ) && (state[unit_ch[unit][IDX_W-1:0]] != AP_IDLE) && committed_known[model_index(
            unit_ch[unit][IDX_W-1:0], unit_word[unit]
        )];
        probe_index[0][unit] <= model_index(unit_ch[unit][IDX_W-1:0], unit_word[unit]);
      end
      probe[1]       <= probe[0];
      probe_index[1] <= probe_index[0];
    end
  end


  // MARKERS AND STATE STEPS
  logic [NUM_CH-1:0] inject_here;
  logic [NUM_CH-1:0] report_here;
  logic [NUM_CH-1:0] retire_here;
  logic [NUM_CH-1:0] owed;  // a marker is owed to an accepted command
  logic [NUM_CH-1:0] due_q;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      inject_here[ch] = inject_valid && (inject_ch == 6'(ch));
      report_here[ch] = report_valid && (report_ch == 6'(ch));
      retire_here[ch] = retire_valid && (retire_ch == 6'(ch));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed  <= '0;
      due_q <= '0;
    end else begin
      due_q <= inject_due;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cmd_ok[ch] && start_state[ch] == AP_IDLE) begin
          owed[ch] <= 1'b1;
        end else if (inject_here[ch]) begin
          owed[ch] <= 1'b0;
        end
      end
    end
  end

  // INJECTION TIMING
  logic [NUM_CH-1:0] direct_armed;  // flush or disabled commit, due at the next sample
  logic [NUM_CH-1:0] park_armed;
  logic [      15:0] park_target                                                          [NUM_CH];
  logic [NUM_CH-1:0] park_late;
  logic [NUM_CH-1:0] report_q;  // report met WAIT_IDLE
  logic [      15:0] report_stamp_q;
  logic [      15:0] report_count_q;
  logic              report_sample_q;
  logic [NUM_CH-1:0] cmd_ok_q;
  logic [NUM_CH-1:0] park_taken;  // WAIT_IDLE left on a report
  logic [NUM_CH-1:0] direct_now;
  logic [      15:0] taken_target;
  logic              taken_late;
  logic [NUM_CH-1:0] due_from_direct;  // the sample of this cycle is the injection sample
  logic [NUM_CH-1:0] due_from_park;
  logic [NUM_CH-1:0] expect_direct_q;
  logic [NUM_CH-1:0] expect_park_q;
  logic [NUM_CH-1:0] due_rise;
  logic [NUM_CH-1:0] park_immediate;
  logic [NUM_CH-1:0] expect_park;

  assign taken_target = report_stamp_q + 16'(D_APPLY);
  assign taken_late   = (taken_target - report_count_q) >= 16'h8000;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      direct_now[ch] = cmd_ok[ch] && (cmd_flush || !active_en[ch]);
      park_taken[ch] = report_q[ch] && !cmd_ok_q[ch] && (state[ch] == AP_WAIT_INJECT);

      due_from_direct[ch] = (direct_now[ch] || direct_armed[ch]) && sample_valid;
      if (park_taken[ch]) begin
        due_from_park[ch] = sample_valid && !park_immediate[ch] &&
                            (taken_late || sample_count[15:0] == taken_target);
      end else begin
        due_from_park[ch] = park_armed[ch] && sample_valid &&
                            (park_late[ch] || sample_count[15:0] == park_target[ch]);
      end
      due_rise[ch] = inject_due[ch] && !due_q[ch];
    end
  end

  // A late report, or one whose injection sample came in the report cycle, is due at once.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      park_immediate[ch] = park_taken[ch] && report_sample_q &&
                           (taken_late || report_count_q == taken_target);
      expect_park[ch] = expect_park_q[ch] || park_immediate[ch];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_armed    <= '0;
      park_armed      <= '0;
      park_late       <= '0;
      report_q        <= '0;
      cmd_ok_q        <= '0;
      expect_direct_q <= '0;
      expect_park_q   <= '0;
    end else begin
      cmd_ok_q <= cmd_ok;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        report_q[ch]        <= report_here[ch] && (state[ch] == AP_WAIT_IDLE);
        expect_direct_q[ch] <= due_from_direct[ch];
        expect_park_q[ch]   <= due_from_park[ch];

        if (direct_now[ch]) begin
          direct_armed[ch] <= !sample_valid;
        end else if (sample_valid) begin
          direct_armed[ch] <= 1'b0;
        end

        if (direct_now[ch] || due_from_park[ch] || park_immediate[ch]) begin
          park_armed[ch] <= 1'b0;
        end else if (park_taken[ch]) begin
          park_armed[ch]  <= 1'b1;
          park_target[ch] <= taken_target;
          park_late[ch]   <= taken_late;
        end
      end
    end
    report_stamp_q  <= report_stamp;
    report_count_q  <= sample_count[15:0];
    report_sample_q <= sample_valid;
  end

  // LOST REPORTS
  // A report that meets WAIT_IDLE is taken, unless an accepted FLUSH of its channel completes in
  // the same cycle, which also leaves WAIT_IDLE.
  logic [NUM_CH-1:0] report_lost;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      report_lost[ch] = report_q[ch] && (state[ch] == AP_WAIT_IDLE);
    end
  end

  // COMMAND STATE CHECK
  // A command is checked against the state of its first access cycle and must still find an
  // allowed state when it completes.
  logic [NUM_CH-1:0] command_bad;

  function automatic logic command_allowed(apply_state_e now, logic flush);
    return (now == AP_IDLE) || (flush && now == AP_WAIT_IDLE);
  endfunction

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      command_bad[ch] = cmd_ok[ch] &&
          !(command_allowed(start_state[ch], cmd_flush) && command_allowed(state[ch], cmd_flush));
    end
  end

  // PROGRESS
  // Samples accepted while a channel waits in WAIT_INJECT. Its marker must issue before sample
  // D_APPLY + 1 of the wait after a park report, and before the second after a direct command.
  localparam int unsigned WAITED_W = 8;

  logic [WAITED_W-1:0] waited[NUM_CH];
  logic [NUM_CH-1:0] direct_wait;
  logic [NUM_CH-1:0] progress_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_wait <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        waited[ch] <= '0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (cmd_ok[ch]) begin
          direct_wait[ch] <= cmd_flush || !active_en[ch];
        end else if (report_here[ch] && state[ch] == AP_WAIT_IDLE) begin
          direct_wait[ch] <= 1'b0;
        end
        if (state[ch] != AP_WAIT_INJECT) begin
          waited[ch] <= '0;
        end else if (sample_valid && waited[ch] != '1) begin
          waited[ch] <= waited[ch] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      progress_bad[ch] = sample_valid && (state[ch] == AP_WAIT_INJECT) && !inject_here[ch] &&
                         (32'(waited[ch]) >= (direct_wait[ch] ? 1 : D_APPLY));
    end
  end

`ifdef FORMAL
  // STATE STEPS
  apply_state_e expect_q[NUM_CH];
  logic         stepped;

  function automatic apply_state_e next_state(apply_state_e now, logic command, logic flush,
                                              logic enabled, logic report, logic inject,
                                              logic retire);
    case (now)
      AP_IDLE: return !command ? AP_IDLE : (!flush && enabled) ? AP_WAIT_IDLE : AP_WAIT_INJECT;
      AP_WAIT_IDLE: return (command || report) ? AP_WAIT_INJECT : AP_WAIT_IDLE;
      AP_WAIT_INJECT: return inject ? AP_IN_FLIGHT : AP_WAIT_INJECT;
      default: return retire ? AP_IDLE : AP_IN_FLIGHT;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepped <= 1'b0;
    end else begin
      stepped <= 1'b1;
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      expect_q[ch] <= next_state(
          state[ch],
          cmd_ok[ch],
          cmd_flush,
          active_en[ch],
          report_here[ch],
          inject_here[ch],
          retire_here[ch]
      );
    end
  end

  // A command accepted in a state that does not allow it fails the step check.
  logic [NUM_CH-1:0] step_bad;
  logic [NUM_CH-1:0] command_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_bad_q <= '0;
    end else begin
      command_bad_q <= command_bad;
    end
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      step_bad[ch] = stepped && (command_bad_q[ch] || state[ch] != expect_q[ch]);
    end
  end

  // MARKER HANDOFF
  // The channelizer relies on these two facts: a due bit clears with its marker, and a channel's
  // enable changes only with its own marker.
  logic [NUM_CH-1:0] inject_q;
  logic [NUM_CH-1:0] active_en_q;
  logic [NUM_CH-1:0] handoff_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inject_q <= '0;
    end else begin
      inject_q <= inject_here;
    end
    active_en_q <= active_en;
  end

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      handoff_bad[ch] = stepped && ((inject_q[ch] && inject_due[ch]) ||
                                    (active_en[ch] != active_en_q[ch] && !inject_q[ch]));
    end
  end

  // DELAYED EVENTS
  logic [       2:0] read_bad;
  logic [NUM_CH-1:0] late_taken_q;
  logic [NUM_CH-1:0] retire_q;
  logic [NUM_CH-1:0] retire_q2;

  always_comb begin
    for (int unit = 0; unit < 3; unit++) begin
      read_bad[unit] = probe[1][unit] &&
                       !(unit_rvalid[unit] && unit_rdata[unit] == committed_value[probe_index[1][unit]]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_taken_q <= '0;
      retire_q     <= '0;
      retire_q2    <= '0;
    end else begin
      retire_q2 <= retire_q;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        late_taken_q[ch] <= park_taken[ch] && taken_late;
        retire_q[ch]     <= retire_here[ch] && (state[ch] == AP_IN_FLIGHT);
      end
    end
  end

  // PROOF PROPERTIES
  // Each property is one clocked expression, so the proof tools can take it.
  logic [NUM_CH-1:0] sequence_bad;
  logic [NUM_CH-1:0] marker_bad;
  logic [NUM_CH-1:0] flush_due_bad;
  logic [NUM_CH-1:0] park_due_bad;
  logic [NUM_CH-1:0] unexpected_due;
  logic [NUM_CH-1:0] late_flag_bad;
  logic [NUM_CH-1:0] apply_done_bad;
  logic              write_bad;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      sequence_bad[ch]   = step_bad[ch];
      marker_bad[ch]     = (inject_here[ch] || inject_due[ch]) && !owed[ch];
      flush_due_bad[ch]  = expect_direct_q[ch] && !due_rise[ch];
      park_due_bad[ch]   = expect_park[ch] && !due_rise[ch];
      unexpected_due[ch] = due_rise[ch] && !(expect_direct_q[ch] || expect_park[ch]);
      late_flag_bad[ch]  = late_taken_q[ch] && !irq_status[IRQ_INTERNAL_OVERFLOW];
      apply_done_bad[ch] = retire_q2[ch] && !irq_status[IRQ_APPLY_DONE];
    end
    write_bad = (write_ok && is_shadow && start_state[shadow_idx] != AP_IDLE) ||
                (store_write && state[store_ch] != AP_IDLE);
  end

  shadow_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !write_bad);
  loaded_set :
  assert property (@(posedge clk) disable iff (!rst_n) read_bad == '0);
  one_marker :
  assert property (@(posedge clk) disable iff (!rst_n) marker_bad == '0);
  state_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) sequence_bad == '0);
  refused_no_change :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_done == (cmd_ok != '0));
  due_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flush_due_bad == '0);
  due_after_park :
  assert property (@(posedge clk) disable iff (!rst_n) park_due_bad == '0);
  due_only_expected :
  assert property (@(posedge clk) disable iff (!rst_n) unexpected_due == '0);
  late_report_flag :
  assert property (@(posedge clk) disable iff (!rst_n) late_flag_bad == '0);
  report_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) report_lost == '0);
  retire_to_idle :
  assert property (@(posedge clk) disable iff (!rst_n) apply_done_bad == '0);
  marker_handoff :
  assert property (@(posedge clk) disable iff (!rst_n) handoff_bad == '0);
  progress :
  assert property (@(posedge clk) disable iff (!rst_n) progress_bad == '0);

  // INDUCTION HELPERS
  // These tie the model above to the wait counters of the sequencer, so that k-induction closes on
  // the timing properties. They name internal signals and exist only for the proof.
  logic [15:0] count_low;

  assign count_low = sample_count[15:0];

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_help
    logic [ 6:0] wait_left;
    logic [15:0] armed_left;
    logic [15:0] taken_left;
    logic        armed_ok;
    logic        taken_ok;
    logic        wait_ok;

    assign wait_left = u_apply.g_ch[ch].wait_samples;
    assign armed_left = park_target[ch] - count_low;
    assign taken_left = taken_target - count_low;
    assign armed_ok   = !park_armed[ch] ||
                        (state[ch] == AP_WAIT_INJECT && !inject_due[ch] && !direct_armed[ch] &&
                         (park_late[ch] ? wait_left == '0 :
                                          (armed_left < 16'(D_APPLY) && wait_left == 7'(armed_left))));
    assign taken_ok   = !(park_taken[ch] && !park_immediate[ch]) ||
                        (!inject_due[ch] && !direct_armed[ch] && !park_armed[ch] &&
                         (taken_late ? wait_left == '0 :
                                       (taken_left < 16'(D_APPLY) && wait_left == 7'(taken_left))));
    assign wait_ok    = (state[ch] != AP_WAIT_INJECT || inject_due[ch] || direct_armed[ch] ||
                         park_armed[ch] || park_taken[ch]) &&
                        (!direct_armed[ch] || (state[ch] == AP_WAIT_INJECT && wait_left == '0 &&
                                               !inject_due[ch] && !park_armed[ch])) &&
                        (!inject_due[ch] || (state[ch] == AP_WAIT_INJECT && !park_armed[ch])) &&
                        (!(park_taken[ch] && taken_late) || u_apply.late_report);

    helper_park :
    assert property (@(posedge clk) disable iff (!rst_n) armed_ok && taken_ok);
    helper_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wait_ok);
    helper_owed :
    assert property (@(posedge clk) disable iff (!rst_n)
                                   owed[ch] == (state[ch] inside {AP_WAIT_IDLE, AP_WAIT_INJECT}));

    // Samples waited and samples left add up to the distance of the park report.
    logic progress_ok;

    assign progress_ok = (!(state[ch] inside {AP_IDLE, AP_WAIT_IDLE}) || waited[ch] == '0) &&
                         (state[ch] != AP_WAIT_INJECT ||
                          (direct_wait[ch] ?
                               (waited[ch] <= 8'd1 && wait_left == '0 && (inject_due[ch] || waited[ch] == '0)) :
                           inject_due[ch] ?
                               (32'(waited[ch]) <= D_APPLY) :
                               (32'(waited[ch]) + 32'(wait_left) < D_APPLY)));

    helper_progress :
    assert property (@(posedge clk) disable iff (!rst_n) progress_ok);
  end

  // The watched store word follows the model, and a unit read of it carries the committed value
  // through both register stages of the store.
  localparam int unsigned STORE_A_W = IDX_W + 4;

  logic [STORE_A_W-1:0] watch_addr;
  logic [         31:0] store_expect;
  logic                 store_ok;
  logic                 frozen_ok;
  logic                 request_ok;
  logic [          2:0] pipe_ok;

  assign watch_addr = {watch_ch, watch_word};
  logic store_pending;  // accepted write of the watched word waits for PREADY

  assign store_pending = u_regs.apb_state == 4'd9 && !u_regs.done_error && u_regs.req_write &&
                         is_shadow && pwrite && watched(
      shadow_idx, shadow_word
  );
  assign store_expect = store_pending ? pwdata : written_value[0];
  assign store_ok      = !(written_known[0] || store_pending) ||
                         u_shadow.u_store.g_flop.mem[watch_addr] == store_expect;
  assign frozen_ok     = !committed_known[0] || state[watch_ch] == AP_IDLE || watch_word >= 4'(SET_WORDS) ||
                         (written_known[0] && written_value[0] == committed_value[0]);
  assign request_ok    = (u_regs.apb_state != 4'd1 || (is_shadow && psel && penable && !u_regs.done_error)) &&
                         ((u_regs.apb_state == 4'd0) || !is_shadow ||
                          (u_regs.req_ch == shadow_idx && u_regs.req_word == shadow_word &&
                           u_regs.req_wdata == pwdata && u_regs.req_write == pwrite &&
                           (u_regs.apb_state inside {4'd1, 4'd9}))) &&
                         (!((u_regs.apb_state == 4'd1 || (u_regs.apb_state == 4'd9 && !u_regs.done_error)) &&
                            is_shadow && pwrite) ||
                          (start_state_q[shadow_idx] == AP_IDLE && state[shadow_idx] == AP_IDLE));

  for (genvar unit = 0; unit < 3; unit++) begin : g_pipe
    assign pipe_ok[unit] = !probe[0][unit] ||
                           (u_shadow.read1_valid && u_shadow.read1_owner == 2'(unit) &&
                            u_shadow.u_store.g_out_reg.read_q &&
                            u_shadow.u_store.read_data == committed_value[0]);
  end

  logic host_read_ok;

  // A shadow read access keeps asking while it waits, so spare host reads can still be in flight
  // in its DONE cycle and the IDLE cycle after it. A command counts its own reads.
  logic [2:0] host_reads;
  logic [2:0] command_reads;

  assign host_reads    = 3'(u_shadow.read1_valid && u_shadow.read1_owner == 2'd3) +
                         3'(u_shadow.read2_valid && u_shadow.read2_owner == 2'd3);
  assign command_reads = u_regs.cmd_issued - u_regs.cmd_returned;
  assign host_read_ok  = (u_regs.apb_state == 4'd5) ?
                             (host_reads == command_reads && u_regs.cmd_returned <= u_regs.cmd_issued &&
                              u_regs.cmd_issued <= 3'd6) :
                         (u_regs.apb_state == 4'd0) ?
                             !(u_shadow.read1_valid && u_shadow.read1_owner == 2'd3) :
                         ((u_regs.apb_state == 4'd1 && !u_regs.req_write) || u_regs.apb_state == 4'd9 ||
                          host_reads == '0);

  helper_store :
  assert property (@(posedge clk) disable iff (!rst_n)
                                 store_ok && frozen_ok && request_ok && host_read_ok &&
                                 u_shadow.last_unit != 2'd3);
  helper_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_ok == '1);

  // REACHABILITY
  cover_loaded_read :
  cover property (@(posedge clk) disable iff (!rst_n) probe[1] != '0);
  cover_flush_due :
  cover property (@(posedge clk) disable iff (!rst_n) (expect_direct_q & due_rise) != '0);
  cover_park_due :
  cover property (@(posedge clk) disable iff (!rst_n) (expect_park & due_rise) != '0);
  cover_late_report :
  cover property (@(posedge clk) disable iff (!rst_n) late_taken_q != '0);
  cover_retire :
  cover property (@(posedge clk) disable iff (!rst_n) retire_q2 != '0);
  cover_refused :
  cover property (@(posedge clk) disable iff (!rst_n) write_refused && is_command);
`else
  // SIMULATION PROPERTIES
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); shadow_write_idle :
  assert property (write_ok && is_shadow |-> start_state[shadow_idx] == AP_IDLE)
  else $error("rdm_ctrl: shadow write to channel %0d accepted outside IDLE", shadow_ch);

  shadow_store_idle :
  assert property (store_write |-> state[store_ch] == AP_IDLE)
  else $error("rdm_ctrl: shadow store of channel %0d written outside IDLE", store_ch);

  for (genvar unit = 0; unit < 3; unit++) begin : g_unit
    loaded_set :
    assert property (
        probe[1][unit] |-> unit_rvalid[unit] &&
                           unit_rdata[unit] == committed_value[probe_index[1][unit]])
    else $error("rdm_ctrl: unit port %0d read a shadow word other than the committed one", unit);
  end

  refused_no_change :
  assert property (cmd_done == (cmd_ok != '0))
  else $error("rdm_ctrl: apply sequencer command without an accepted COMMAND, or the reverse");

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    one_marker :
    assert property (inject_here[ch] || inject_due[ch] |-> owed[ch])
    else $error("rdm_ctrl: channel %0d marker without an accepted command, or a second one", ch);

    state_idle :
    assert property (state[ch] == AP_IDLE && !cmd_ok[ch] |=> state[ch] == AP_IDLE)
    else $error("rdm_ctrl: channel %0d left IDLE without a command", ch);

    state_commit :
    assert property (state[ch] == AP_IDLE && cmd_ok[ch] |=> state[ch] == (($past(
        cmd_flush
    ) || !$past(
        active_en[ch]
    )) ? AP_WAIT_INJECT : AP_WAIT_IDLE))
    else $error("rdm_ctrl: channel %0d took the wrong state on a command", ch);

    state_wait_idle :
    assert property (
        state[ch] == AP_WAIT_IDLE && (cmd_ok[ch] || report_here[ch]) |=> state[ch] == AP_WAIT_INJECT)
    else $error("rdm_ctrl: channel %0d missed a park report or flush", ch);

    state_park_hold :
    assert property (
        state[ch] == AP_WAIT_IDLE && !cmd_ok[ch] && !report_here[ch] |=> state[ch] == AP_WAIT_IDLE)
    else $error("rdm_ctrl: channel %0d left WAIT_IDLE without a report or flush", ch);

    state_inject :
    assert property (state[ch] == AP_WAIT_INJECT |=> state[ch] == ($past(
        inject_here[ch]
    ) ? AP_IN_FLIGHT : AP_WAIT_INJECT))
    else $error("rdm_ctrl: channel %0d left WAIT_INJECT without its marker", ch);

    state_in_flight :
    assert property (state[ch] == AP_IN_FLIGHT |=> state[ch] == ($past(
        retire_here[ch]
    ) ? AP_IDLE : AP_IN_FLIGHT))
    else $error("rdm_ctrl: channel %0d left IN_FLIGHT without its retirement", ch);

    command_state :
    assert property (!command_bad[ch])
    else $error("rdm_ctrl: channel %0d accepted a command in a state that refuses it", ch);

    due_after_flush :
    assert property (due_from_direct[ch] |=> due_rise[ch])
    else $error("rdm_ctrl: channel %0d marker not due at the sample after its command", ch);

    due_after_park :
    assert property (expect_park[ch] |-> due_rise[ch])
    else $error("rdm_ctrl: channel %0d marker not due at its injection sample", ch);

    due_only_expected :
    assert property (due_rise[ch] |-> expect_direct_q[ch] || expect_park[ch])
    else $error("rdm_ctrl: channel %0d marker due at an unexpected sample", ch);

    late_report_flag :
    assert property (park_taken[ch] && taken_late |=> irq_status[IRQ_INTERNAL_OVERFLOW])
    else $error("rdm_ctrl: channel %0d late park report did not set INTERNAL_OVERFLOW", ch);

    report_not_lost :
    assert property (!report_lost[ch])
    else $error("rdm_ctrl: channel %0d park report ignored without an accepted flush", ch);

    retire_to_idle :
    assert property (retire_here[ch] && state[ch] == AP_IN_FLIGHT |=> ##1 irq_status[IRQ_APPLY_DONE])
    else $error("rdm_ctrl: channel %0d retirement did not raise APPLY_DONE", ch);

    progress :
    assert property (!progress_bad[ch])
    else $error("rdm_ctrl: channel %0d marker not issued within its bound of samples", ch);

    marker_handoff_due :
    assert property (inject_here[ch] |=> !inject_due[ch])
    else $error("rdm_ctrl: channel %0d injection still due after its marker", ch);

    marker_handoff_enable :
    assert property (!inject_here[ch] |=> $stable(active_en[ch]))
    else $error("rdm_ctrl: channel %0d enable changed without its marker", ch);
  end
`endif

endmodule

// Per-channel apply handshake, injection samples and the active and pending sets.
module rdm_ctrl_apply #(
    parameter  int unsigned NUM_CH     = 48,
    parameter  int unsigned PAGE_CNT_W = 10,
    localparam int unsigned IDX_W      = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic             clk,
    input logic             rst_n,
          rdm_sched_if.ctrl sched,
          rdm_park_if.ctrl  park,

    // accepted command, in the cycle its APB access completes
    input  logic                  cmd_valid,
    input  logic [     IDX_W-1:0] cmd_ch,
    input  logic                  cmd_flush,
    input  logic [PAGE_CNT_W-1:0] cmd_quota,
    output logic                  report_taken,

    // shadow words that the channelizer and the bank lock need
    input logic             ctrl_write,
    input logic             freq_write,
    input logic [IDX_W-1:0] write_ch,
    input logic [     31:0] write_data,

    input logic             retire_valid,
    input logic [IDX_W-1:0] retire_ch,

    // stamp registers, read data the next cycle
    input  logic             stamp_read,
    input  logic [IDX_W-1:0] stamp_ch,
    input  logic [      1:0] stamp_sel,   // 0 restart, 1 commit, 2 park
    output logic [     31:0] stamp_rdata,

    output rdm_pkg::apply_state_e                          state       [NUM_CH],
    output logic                  [            NUM_CH-1:0] active_en,
    output rdm_pkg::rate_e                                 active_rate [NUM_CH],
    output logic                  [   rdm_pkg::BANK_W-1:0] active_bank [NUM_CH],
    output logic                  [        PAGE_CNT_W-1:0] active_quota[NUM_CH],
    output logic                  [            NUM_CH-1:0] pend_en,
    output rdm_pkg::rate_e                                 pend_rate   [NUM_CH],
    output logic                  [        PAGE_CNT_W-1:0] pend_quota  [NUM_CH],
    output logic                  [        PAGE_CNT_W-1:0] limit_quota [NUM_CH],
    output logic                  [rdm_pkg::NUM_BANKS-1:0] bank_locked,
    input  logic                  [                  31:0] sample_count,
    output logic                                           apply_done,
    output logic                                           late_report,
    output logic                                           misorder
);

  import rdm_pkg::*;

  localparam int unsigned WAIT_W = 7;  // samples left before the injection sample

  // SAMPLE COUNTER
  logic [31:0] last_stamp;  // stamp of the newest accepted sample

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_stamp <= '0;
    end else if (sched.sample_valid) begin
      last_stamp <= sample_count;
    end
  end

  // The count itself is kept in the parent beside the other event counters,
  // which share its registered byte carries.
  assign sched.sample_count = sample_count;

  // PARK REPORT
  // The injection sample is n_p + D_APPLY. The distance to it is taken from
  // the stamp of the sample that is accepted in the report cycle, or would be.
  logic [  IDX_W-1:0] report_ch;
  logic [STAMP_W-1:0] report_dist;
  logic               report_late;
  logic               report_flushed;  // an accepted FLUSH of the channel completes now

  assign report_ch = park.report_ch[IDX_W-1:0];
  assign report_dist = park.report_stamp + STAMP_W'(D_APPLY) - sample_count[STAMP_W-1:0];
  assign report_late = report_dist[STAMP_W-1];
  assign report_flushed = cmd_valid && cmd_flush && (cmd_ch == report_ch);
  assign report_taken = park.report_valid && (state[report_ch] == AP_WAIT_IDLE) && !report_flushed;

  // PER-CHANNEL HANDSHAKE
  logic     [NUM_CH-1:0] flush_pending;
  logic     [BANK_W-1:0] pend_bank                                             [NUM_CH];
  logic     [NUM_CH-1:0] bank_named;  // SH_CTRL written since reset
  logic     [NUM_CH-1:0] prev_en;  // old set enabled, until the marker retires
  logic     [BANK_W-1:0] prev_bank                                             [NUM_CH];
  logic     [NUM_CH-1:0] inject_here;
  // verilator lint_off UNUSEDSIGNAL
  sh_ctrl_t              ctrl_word;  // reserved bits are ignored
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl_word = write_data;

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    logic               cmd_here;
    logic               report_here;
    logic               write_here;
    logic               fire;
    logic [ WAIT_W-1:0] wait_samples;
    logic [STAMP_W-1:0] commit_low;

    assign cmd_here        = cmd_valid && (cmd_ch == IDX_W'(ch));
    assign report_here     = report_taken && (report_ch == IDX_W'(ch));
    assign write_here      = write_ch == IDX_W'(ch);
    assign inject_here[ch] = sched.inject_valid && (sched.inject_ch == CH_W'(ch));

    // The marker is due at the next accepted sample once the wait has run out,
    // including a sample accepted in the cycle of the command or report.
    always_comb begin
      fire = 1'b0;
      if (state[ch] == AP_WAIT_INJECT && wait_samples == '0 && !sched.inject_due[ch]) begin
        fire = 1'b1;
      end
      if (cmd_here && (cmd_flush || !active_en[ch])) begin
        fire = 1'b1;
      end
      if (report_here && (report_late || report_dist == '0)) begin
        fire = 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[ch]              <= AP_IDLE;
        wait_samples           <= '0;
        flush_pending[ch]      <= 1'b0;
        sched.inject_due[ch]   <= 1'b0;
        sched.inject_flush[ch] <= 1'b0;
        active_en[ch]          <= 1'b0;
        active_rate[ch]        <= RATE_2400;
        active_bank[ch]        <= '0;
        active_quota[ch]       <= '0;
        pend_en[ch]            <= 1'b0;
        pend_rate[ch]          <= RATE_2400;
        pend_bank[ch]          <= '0;
        pend_quota[ch]         <= '0;
        bank_named[ch]         <= 1'b0;
        limit_quota[ch]        <= '0;
        prev_en[ch]            <= 1'b0;
        prev_bank[ch]          <= '0;
        commit_low             <= '0;
      end else begin
        // command
        if (cmd_here) begin
          pend_quota[ch]    <= cmd_quota;
          commit_low        <= sample_count[STAMP_W-1:0];
          flush_pending[ch] <= cmd_flush;
          wait_samples      <= '0;
          state[ch]         <= (cmd_flush || !active_en[ch]) ? AP_WAIT_INJECT : AP_WAIT_IDLE;
        end

        // park report
        if (report_here) begin
          state[ch] <= AP_WAIT_INJECT;
          if (report_late || report_dist == '0) begin
            wait_samples <= '0;
          end else begin
            wait_samples <= WAIT_W'(report_dist) - WAIT_W'(sched.sample_valid);
          end
        end else if (state[ch] == AP_WAIT_INJECT && sched.sample_valid && wait_samples != '0) begin
          wait_samples <= wait_samples - 1'b1;
        end

        // injection due
        if (inject_here[ch]) begin
          sched.inject_due[ch]   <= 1'b0;
          sched.inject_flush[ch] <= 1'b0;
        end else if (fire && sched.sample_valid) begin
          sched.inject_due[ch]   <= 1'b1;
          sched.inject_flush[ch] <= cmd_here ? cmd_flush : flush_pending[ch];
        end

        // marker issued: the pending set becomes active
        // The old set's last items are still in the chain behind the marker,
        // so its quota and its bank stay in force until the marker retires.
        if (inject_here[ch]) begin
          state[ch] <= AP_IN_FLIGHT;
          active_en[ch] <= pend_en[ch];
          active_rate[ch] <= pend_rate[ch];
          active_bank[ch] <= pend_bank[ch];
          active_quota[ch] <= pend_quota[ch];
          limit_quota[ch]  <= (pend_quota[ch] > active_quota[ch]) ? pend_quota[ch] : active_quota[ch];
          prev_en[ch] <= active_en[ch];
          prev_bank[ch] <= active_bank[ch];
        end

        // marker retired
        if (retire_valid && retire_ch == IDX_W'(ch)) begin
          state[ch]       <= AP_IDLE;
          limit_quota[ch] <= active_quota[ch];
          prev_en[ch]     <= 1'b0;
        end

        // shadow words
        if (ctrl_write && write_here) begin
          pend_en[ch]    <= ctrl_word.enable;
          pend_rate[ch]  <= ctrl_word.rate;
          pend_bank[ch]  <= ctrl_word.bank;
          bank_named[ch] <= 1'b1;
        end
        if (freq_write && write_here) begin
          sched.pend_freq[ch] <= write_data;
        end
      end
    end

    assign sched.active_en[ch]   = active_en[ch];
    assign sched.pend_en[ch]     = pend_en[ch];
    assign sched.pend_rate[ch]   = pend_rate[ch];
    assign sched.pend_bank[ch]   = pend_bank[ch];
    assign park.req[ch]          = (state[ch] == AP_WAIT_IDLE);
    assign park.commit_stamp[ch] = commit_low;
  end

  // BANK LOCK
  always_comb begin
    bank_locked = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (active_en[ch]) begin
        bank_locked[active_bank[ch]] = 1'b1;
      end
      if (prev_en[ch]) begin
        bank_locked[prev_bank[ch]] = 1'b1;
      end
      if (bank_named[ch]) begin
        bank_locked[pend_bank[ch]] = 1'b1;
      end
    end
  end

  // EVENTS
  logic             retire_in_flight;
  logic [IDX_W-1:0] inject_ch;

  assign inject_ch        = sched.inject_ch[IDX_W-1:0];
  assign retire_in_flight = (state[retire_ch] == AP_IN_FLIGHT);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_done  <= 1'b0;
      late_report <= 1'b0;
      misorder    <= 1'b0;
    end else begin
      apply_done <= retire_valid;
      late_report <= report_taken && report_late;
      misorder    <= (retire_valid && !retire_in_flight) ||
                     (sched.inject_valid && !sched.inject_due[inject_ch]);
    end
  end

  // STAMP REGISTERS
  // Each store reads back zero until its channel is first written, because
  // the registers reset to zero and the RAM does not.
  logic [       31:0] restart_rdata;
  logic [       31:0] commit_rdata;
  logic [STAMP_W-1:0] park_rdata;
  logic [ NUM_CH-1:0] restart_written;
  logic [ NUM_CH-1:0] commit_written;
  logic [ NUM_CH-1:0] park_written;
  logic [       31:0] restart_stamp;
  logic               read_restart;
  logic               read_commit;
  logic               read_park;
  logic               bypass_restart;
  logic               bypass_park;
  logic [        1:0] read_sel;
  logic [  IDX_W-1:0] read_ch;

  assign restart_stamp = last_stamp + 1'b1;
  assign read_restart  = stamp_read && (stamp_sel == 2'd0);
  assign read_commit   = stamp_read && (stamp_sel == 2'd1);
  assign read_park     = stamp_read && (stamp_sel == 2'd2);

  rdm_ram_2p #(
      .DEPTH          (NUM_CH),
      .WIDTH          (32),
      .ALLOW_COLLISION(1'b1)
  ) u_restart (
      .clk    (clk),
      .wr_en  (sched.inject_valid),
      .wr_addr(inject_ch),
      .wr_data(restart_stamp),
      .rd_en  (read_restart),
      .rd_addr(stamp_ch),
      .rd_data(restart_rdata)
  );

  rdm_ram_2p #(
      .DEPTH(NUM_CH),
      .WIDTH(32)
  ) u_commit (
      .clk    (clk),
      .wr_en  (cmd_valid),
      .wr_addr(cmd_ch),
      .wr_data(sample_count),
      .rd_en  (read_commit),
      .rd_addr(stamp_ch),
      .rd_data(commit_rdata)
  );

  rdm_ram_2p #(
      .DEPTH          (NUM_CH),
      .WIDTH          (STAMP_W),
      .ALLOW_COLLISION(1'b1)
  ) u_park (
      .clk    (clk),
      .wr_en  (report_taken),
      .wr_addr(report_ch),
      .wr_data(park.report_stamp),
      .rd_en  (read_park),
      .rd_addr(stamp_ch),
      .rd_data(park_rdata)
  );

  // A read that meets a write of the same channel returns the new value.
  logic [31:0] restart_bypass;
  logic [STAMP_W-1:0] park_bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_written <= '0;
      commit_written  <= '0;
      park_written    <= '0;
    end else begin
      if (sched.inject_valid) begin
        restart_written[inject_ch] <= 1'b1;
      end
      if (cmd_valid) begin
        commit_written[cmd_ch] <= 1'b1;
      end
      if (report_taken) begin
        park_written[report_ch] <= 1'b1;
      end
    end
    read_sel       <= stamp_sel;
    read_ch        <= stamp_ch;
    bypass_restart <= sched.inject_valid && (inject_ch == stamp_ch);
    bypass_park    <= report_taken && (report_ch == stamp_ch);
    restart_bypass <= restart_stamp;
    park_bypass    <= park.report_stamp;
  end

  always_comb begin
    stamp_rdata = '0;
    case (read_sel)
      2'd0: begin
        if (bypass_restart) begin
          stamp_rdata = restart_bypass;
        end else if (restart_written[read_ch]) begin
          stamp_rdata = restart_rdata;
        end
      end
      2'd1: begin
        if (commit_written[read_ch]) begin
          stamp_rdata = commit_rdata;
        end
      end
      default: begin
        if (bypass_park) begin
          stamp_rdata = 32'(park_bypass);
        end else if (park_written[read_ch]) begin
          stamp_rdata = 32'(park_rdata);
        end
      end
    endcase
  end

endmodule

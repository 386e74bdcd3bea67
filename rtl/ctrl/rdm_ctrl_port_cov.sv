// Cover points and checks of APB refusals, and of input samples at the minimum spacing.
module rdm_ctrl_port_cov
  import rdm_pkg::*;
#(
    parameter  int unsigned NUM_CH      = 48,
    parameter  int unsigned RATE_BUDGET = 96,
    localparam int unsigned IDX_W       = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic         [      15:2] paddr,
    input logic         [      31:0] pwdata,
    input logic         [       3:0] pstrb,
    input logic                      pready,
    input logic                      pslverr,
    input apply_state_e              state       [NUM_CH],
    input logic                      report_valid,
    input logic         [  CH_W-1:0] report_ch,
    input logic                      sample_valid,
    input logic         [NUM_CH-1:0] active_en,
    input logic         [NUM_CH-1:0] inject_due,
    input logic                      inject_valid,
    input logic         [  CH_W-1:0] inject_ch,
    input rate_e                     pend_rate   [NUM_CH]
);

  localparam logic [15:0] COEF_BASE = 16'h1000;
  localparam logic [15:0] COEF_END = 16'h3000;
  localparam logic [15:0] CHANNEL_BASE = 16'h4000;
  localparam logic [15:0] COMMAND_ADDR = 16'h0014;
  localparam int unsigned COMMIT_BIT = 8;
  localparam int unsigned FLUSH_BIT = 9;
  localparam int unsigned GAP_W = 16;

  // The first edge resets the control state, so checks start at the second.
  logic armed;

  always_ff @(posedge clk) begin
    armed <= rst_n;
  end

  // ADDRESS DECODE
  logic [15:0] addr;
  logic [ 8:0] channel;
  logic [ 6:0] offset;
  logic        is_global;
  logic        is_coef;
  logic        is_channel;
  logic        is_shadow;
  logic        is_command;
  logic        unmapped;
  logic        read_only;

  assign addr       = {paddr, 2'b00};
  assign channel    = 9'((addr - CHANNEL_BASE) >> 7);
  assign offset     = addr[6:0];
  assign is_global  = addr < COEF_BASE;
  assign is_coef    = addr >= COEF_BASE && addr < COEF_END;
  assign is_channel = addr >= CHANNEL_BASE && 32'(channel) < NUM_CH;
  assign is_shadow  = is_channel && offset <= 7'h2C;
  assign is_command = addr == COMMAND_ADDR;

  always_comb begin
    unmapped = 1'b0;
    if (is_global) begin
      unmapped = addr > 16'h002C;
    end else if (!is_coef) begin
      unmapped = !is_channel || (offset >= 7'h30 && offset <= 7'h3C) || offset >= 7'h60;
    end
  end

  always_comb begin
    read_only = 1'b0;
    if (is_global) begin
      read_only = addr inside {16'h0000, 16'h0004, 16'h0010, 16'h0018, 16'h001C, 16'h0028, 16'h002C};
    end else if (is_channel) begin
      read_only = offset inside {7'h40, 7'h44, 7'h48, 7'h4C, 7'h50};
    end
  end

  // ACCESS PHASE
  // The apply state is taken in the first cycle of the access phase, and a park report of the
  // command's channel is noted in any access cycle before the one with PREADY.
  logic               in_access;
  logic               first_cycle;
  logic               done;
  logic               report_before;
  apply_state_e       state_first;
  apply_state_e       state_first_q;
  logic         [5:0] command_ch;
  logic         [5:0] target_ch;

  assign first_cycle = psel && penable && !in_access;
  assign done        = psel && penable && pready;
  assign command_ch  = pwdata[5:0];
  assign target_ch   = is_command ? command_ch : channel[5:0];
  assign state_first = (32'(target_ch) < NUM_CH) ? state[IDX_W'(target_ch)] : AP_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_access     <= 1'b0;
      report_before <= 1'b0;
      state_first_q <= AP_IDLE;
    end else begin
      in_access <= psel && penable && !pready;
      if (first_cycle) begin
        state_first_q <= state_first;
      end
      if (!(psel && penable) || done) begin
        report_before <= 1'b0;
      end else if (report_valid && 6'(report_ch) == target_ch) begin
        report_before <= 1'b1;
      end
    end
  end

  // REFUSAL CLASSES
  // Each refused transfer falls in exactly one class, taken in the order of the interface's
  // list, so a COMMAND refused by admission is one that no earlier rule refuses.
  apply_state_e       state_access;
  logic               full_strobe;
  logic               write_ok;
  logic         [1:0] command_bits;
  logic               err_unmapped;
  logic               err_strobe;
  logic               err_read_only;
  logic               err_shadow_state;
  logic               err_coef;
  logic               cmd_channel;
  logic               cmd_both;
  logic               cmd_neither;
  logic               cmd_commit_state;
  logic               cmd_flush_state;
  logic               cmd_park_race;
  logic               cmd_other;

  assign state_access = first_cycle ? state_first : state_first_q;
  assign full_strobe = pstrb == 4'hF;
  assign write_ok = pwrite && full_strobe && !unmapped && !read_only;
  assign command_bits = {pwdata[FLUSH_BIT], pwdata[COMMIT_BIT]};
  assign err_unmapped = unmapped;
  assign err_strobe = !unmapped && pwrite && !full_strobe;
  assign err_read_only = !unmapped && pwrite && full_strobe && read_only;
  assign err_shadow_state = write_ok && is_shadow && state_access != AP_IDLE;
  assign err_coef = write_ok && is_coef;
  assign cmd_channel = write_ok && is_command && 32'(command_ch) >= NUM_CH;
  assign cmd_both = write_ok && is_command && !cmd_channel && command_bits == 2'b11;
  assign cmd_neither = write_ok && is_command && !cmd_channel && command_bits == 2'b00;
  assign cmd_commit_state = write_ok && is_command && !cmd_channel && command_bits == 2'b01 &&
                            state_access != AP_IDLE;
  assign cmd_flush_state  = write_ok && is_command && !cmd_channel && command_bits == 2'b10 &&
                            state_access inside {AP_WAIT_INJECT, AP_IN_FLIGHT};
  assign cmd_park_race    = write_ok && is_command && !cmd_channel && command_bits == 2'b10 &&
                            state_access == AP_WAIT_IDLE && report_before;
  assign cmd_other        = write_ok && is_command && !cmd_channel && !cmd_both && !cmd_neither &&
                            !cmd_commit_state && !cmd_flush_state && !cmd_park_race;

  // REFUSALS THAT NEVER DEPEND ON ADMISSION OR LOCKS
  a_unmapped_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done && err_unmapped |-> pslverr)
  else $error("rdm_ctrl: access to unmapped address %h completed without PSLVERR", addr);
  a_strobe_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done && err_strobe |-> pslverr)
  else $error("rdm_ctrl: write to %h with PSTRB %b completed without PSLVERR", addr, pstrb);
  a_read_only_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done && err_read_only |-> pslverr)
  else $error("rdm_ctrl: write to read-only %h completed without PSLVERR", addr);
  a_shadow_state_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done && err_shadow_state |-> pslverr)
  else $error("rdm_ctrl: shadow write to %h outside IDLE completed without PSLVERR", addr);
  a_command_refused :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      done && (cmd_channel || cmd_both || cmd_neither || cmd_commit_state || cmd_flush_state ||
               cmd_park_race) |-> pslverr)
  else $error("rdm_ctrl: COMMAND %h completed without PSLVERR", pwdata);
  a_read_accepted :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) done && !pwrite && !unmapped |-> !pslverr)
  else $error("rdm_ctrl: read of mapped address %h refused", addr);

  // APB REFUSALS
  c_err_unmapped_global :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && err_unmapped && is_global);
  c_err_unmapped_coef :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && pslverr && err_unmapped && !is_global && addr < CHANNEL_BASE);
  c_err_channel_past :
  cover property (@(posedge clk) disable iff (!rst_n)
      done && pslverr && addr >= CHANNEL_BASE && 32'(channel) >= NUM_CH);
  c_err_reserved_word :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && err_unmapped && is_channel);
  c_err_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && err_strobe);
  c_err_read_only :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && err_read_only);
  c_err_shadow_not_idle :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && err_shadow_state);
  c_err_locked_bank :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && err_coef);

  // REFUSED COMMANDS
  c_cmd_channel_past :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && cmd_channel);
  c_cmd_both_bits :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && cmd_both);
  c_cmd_no_bit :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && cmd_neither);
  c_cmd_commit_not_idle :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && cmd_commit_state);
  c_cmd_flush_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && cmd_flush_state);
  c_cmd_flush_after_park :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && cmd_park_race);
  c_cmd_admission :
  cover property (@(posedge clk) disable iff (!rst_n) done && pslverr && cmd_other);

  // INPUT SPACING
  // The active rate of a channel is its pending rate when its marker issues.
  rate_e                   rate_q     [NUM_CH];
  logic        [GAP_W-1:0] since;
  int unsigned             sweep;
  int unsigned             units_used;

  function automatic int unsigned rate_units(rate_e rate);
    case (rate)
      RATE_2400: return 1;
      RATE_4800: return 2;
      default:   return 4;
    endcase
  endfunction

  // The specification's minimum sample spacing in cycles.
  function automatic int unsigned s_min(int unsigned sweep_channels,
                                        int unsigned rate_units_in_use);
    int unsigned by_rate = (100 * rate_units_in_use + RATE_BUDGET - 1) / RATE_BUDGET;
    return (sweep_channels + 16 > by_rate) ? sweep_channels + 16 : by_rate;
  endfunction

  always_ff @(posedge clk) begin
    if (inject_valid && 32'(inject_ch) < NUM_CH) begin
      rate_q[IDX_W'(inject_ch)] <= pend_rate[IDX_W'(inject_ch)];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since <= '0;
    end else if (sample_valid) begin
      since <= GAP_W'(1);
    end else if (since != '0 && since != '1) begin
      since <= since + 1'b1;
    end
  end

  always_comb begin
    sweep = 0;
    units_used = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (active_en[ch]) begin
        sweep += 1;
        units_used += rate_units(rate_q[ch]);
      end
    end
  end

  c_spacing_at_s_min :
  cover property (@(posedge clk) disable iff (!rst_n)
      sample_valid && since != '0 && active_en != '0 && inject_due == '0 && !inject_valid &&
      32'(since) == s_min(
      sweep, units_used
  ));

endmodule

bind rdm_ctrl rdm_ctrl_port_cov #(
    .NUM_CH     (NUM_CH),
    .RATE_BUDGET(RATE_BUDGET)
) u_port_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr[15:2]),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pready      (pready),
    .pslverr     (pslverr),
    .state       (state),
    .report_valid(park.report_valid),
    .report_ch   (park.report_ch),
    .sample_valid(sched.sample_valid),
    .active_en   (sched.active_en),
    .inject_due  (sched.inject_due),
    .inject_valid(sched.inject_valid),
    .inject_ch   (sched.inject_ch),
    .pend_rate   (sched.pend_rate)
);

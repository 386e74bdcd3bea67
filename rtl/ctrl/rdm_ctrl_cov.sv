// Cover points of the apply handshake.
module rdm_ctrl_cov
  import rdm_pkg::*;
#(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned IDX_W  = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic                      clk,
    input logic                      rst_n,
    input apply_state_e              state          [NUM_CH],
    input logic         [NUM_CH-1:0] active_en,
    input logic                      cmd_valid,
    input logic         [ IDX_W-1:0] cmd_ch,
    input logic                      cmd_flush,
    input logic                      report_valid,
    input logic         [ IDX_W-1:0] report_ch,
    input logic                      report_block,
    input logic         [ IDX_W-1:0] report_block_ch,
    input logic                      late_report
);

  // STATE TRANSITIONS
  apply_state_e state_q             [NUM_CH];
  logic         to_wait_idle;
  logic         idle_to_wait_inject;
  logic         park_to_wait_inject;
  logic         to_in_flight;
  logic         to_idle;

  always_ff @(posedge clk) begin
    state_q <= state;
  end

  always_comb begin
    to_wait_idle        = 1'b0;
    idle_to_wait_inject = 1'b0;
    park_to_wait_inject = 1'b0;
    to_in_flight        = 1'b0;
    to_idle             = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      to_wait_idle |= state_q[ch] == AP_IDLE && state[ch] == AP_WAIT_IDLE;
      idle_to_wait_inject |= state_q[ch] == AP_IDLE && state[ch] == AP_WAIT_INJECT;
      park_to_wait_inject |= state_q[ch] == AP_WAIT_IDLE && state[ch] == AP_WAIT_INJECT;
      to_in_flight |= state_q[ch] == AP_WAIT_INJECT && state[ch] == AP_IN_FLIGHT;
      to_idle |= state_q[ch] == AP_IN_FLIGHT && state[ch] == AP_IDLE;
    end
  end

  c_idle_to_wait_idle :
  cover property (@(posedge clk) disable iff (!rst_n) to_wait_idle);
  c_idle_to_wait_inject :
  cover property (@(posedge clk) disable iff (!rst_n) idle_to_wait_inject);
  c_wait_idle_to_wait_inject :
  cover property (@(posedge clk) disable iff (!rst_n) park_to_wait_inject);
  c_wait_inject_to_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) to_in_flight);
  c_in_flight_to_idle :
  cover property (@(posedge clk) disable iff (!rst_n) to_idle);

  // COMMANDS
  c_commit_enabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_flush && active_en[cmd_ch] && state[cmd_ch] == AP_IDLE);
  c_commit_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_flush && !active_en[cmd_ch] && state[cmd_ch] == AP_IDLE);
  c_flush_in_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_flush && state[cmd_ch] == AP_IDLE);
  c_flush_in_wait_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_flush && state[cmd_ch] == AP_WAIT_IDLE);

  // PARK REPORTS
  c_late_report :
  cover property (@(posedge clk) disable iff (!rst_n) late_report);
  c_report_meets_flush :
  cover property (@(posedge clk) disable iff (!rst_n)
      report_valid && report_block && report_block_ch == report_ch);

endmodule

bind rdm_ctrl_apply rdm_ctrl_cov #(
    .NUM_CH(NUM_CH)
) u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .state          (state),
    .active_en      (active_en),
    .cmd_valid      (cmd_valid),
    .cmd_ch         (cmd_ch),
    .cmd_flush      (cmd_flush),
    .report_valid   (park.report_valid),
    .report_ch      (report_ch),
    .report_block   (cmd_valid && cmd_flush),
    .report_block_ch(cmd_ch),
    .late_report    (late_report)
);

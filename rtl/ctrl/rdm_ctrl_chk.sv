// Assertions bound to the control unit.
module rdm_ctrl_chk #(
    parameter int unsigned NUM_CH = 48
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pready,
    input logic                               pslverr,
    input logic                  [      31:0] prdata,
    input logic                               irq,
    input logic                  [       4:0] irq_status,
    input logic                  [       4:0] irq_enable,
    input rdm_pkg::apply_state_e              state         [NUM_CH],
    input logic                  [NUM_CH-1:0] inject_due,
    input logic                  [NUM_CH-1:0] park_req,
    input logic                               inject_valid,
    input logic                  [       5:0] inject_ch,
    input logic                               retire_valid,
    input logic                  [       5:0] retire_ch,
    input logic                               close_valid,
    input logic                  [       5:0] close_ch,
    input rdm_pkg::end_cause_e                close_cause,
    input logic                               misorder,
    input logic                  [       2:0] count_overflow,
    input logic                               coef_req,
    input logic                               coef_ack
);

  import rdm_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB
  a_ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("rdm_ctrl: PREADY outside an access phase");

  a_wait_bound :
  assert property (psel && penable && !pready |-> ##[1:256] pready)
  else $error("rdm_ctrl: access waited more than 256 cycles");

  a_response_known :
  assert property (pready |-> !$isunknown({pslverr, prdata}))
  else $error("rdm_ctrl: unknown read data or error at PREADY");

  a_coef_held :
  assert property (coef_req && !coef_ack |=> coef_req)
  else $error("rdm_ctrl: coefficient request dropped before its acknowledge");

  // APPLY HANDSHAKE
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_due_state :
    assert property (inject_due[ch] |-> state[ch] == AP_WAIT_INJECT)
    else $error("rdm_ctrl: channel %0d injection due outside WAIT_INJECT", ch);

    a_park_state :
    assert property (park_req[ch] == (state[ch] == AP_WAIT_IDLE))
    else $error("rdm_ctrl: channel %0d park request does not follow WAIT_IDLE", ch);
  end

  a_inject_due :
  assert property (inject_valid |-> inject_due[inject_ch])
  else $error("rdm_ctrl: marker of channel %0d issued without an injection due", inject_ch);

  a_retire_in_flight :
  assert property (retire_valid |-> state[retire_ch] == AP_IN_FLIGHT)
  else $error("rdm_ctrl: channel %0d retired outside IN_FLIGHT", retire_ch);

  a_no_misorder :
  assert property (!misorder)
  else $error("rdm_ctrl: marker or retirement out of order");

  a_counter_slot :
  assert property (count_overflow == '0)
  else $error("rdm_ctrl: counter event lost");

  // A close event carries no handshake. Its channel indexes the counter bank,
  // so one past NUM_CH would count on a channel that the index aliases.
  a_close_event :
  assert property (close_valid |-> (32'(close_ch) < NUM_CH) && !$isunknown(close_cause))
  else $error("rdm_ctrl: close event of channel %0d", close_ch);

  // INTERRUPT
  a_irq_level :
  assert property (irq == ((irq_status & irq_enable) != '0))
  else $error("rdm_ctrl: irq does not follow IRQ_STATUS and IRQ_ENABLE");

endmodule

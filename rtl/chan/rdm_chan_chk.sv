// Assertions on the channelizer's handshakes, queues and sweep order.
module rdm_chan_chk
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH    = 48,
    parameter int unsigned REUSE_GAP = 5,
    parameter int unsigned QUEUE_W   = 8
) (
    input logic clk,
    input logic rst_n,
    input logic s_axis_tvalid,

    // control
    input logic            sample_valid,
    input logic            overrun,
    input logic            inject_valid,
    input logic [CH_W-1:0] inject_ch,

    // sweep
    input logic            slot_valid,
    input logic [CH_W-1:0] slot_ch,

    // FIR queue
    input logic               push,
    input logic               queue_full,
    input logic               queue_valid,
    input logic               queue_pop,
    input logic [QUEUE_W-1:0] queue_level,

    // coefficients
    input logic coef_req,
    input logic coef_ack,
    input logic coef_read,
    input logic host_access,

    // output
    input logic                     out_valid,
    input logic                     out_ready,
    input item_hdr_t                out_hdr,
    input logic signed [SAMP_W-1:0] out_i,
    input logic signed [SAMP_W-1:0] out_q,
    input logic                     overflow
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // INPUT AND CONTROL
  a_accept_or_overrun :
  assert property (!(sample_valid && overrun))
  else $error("rdm_chan: sample accepted and dropped in one cycle");
  a_accept_has_input :
  assert property ((sample_valid || overrun) |-> $past(s_axis_tvalid))
  else $error("rdm_chan: acceptance with no input sample");
  a_inject_in_slot :
  assert property (inject_valid |-> slot_valid && inject_ch == slot_ch)
  else $error("rdm_chan: marker outside its slot");
  a_inject_range :
  assert property (inject_valid |-> 32'(inject_ch) < NUM_CH)
  else $error("rdm_chan: marker for channel %0d", inject_ch);

  // SWEEP ORDER
  a_slot_range :
  assert property (slot_valid |-> 32'(slot_ch) < NUM_CH)
  else $error("rdm_chan: slot for channel %0d", slot_ch);
  a_slot_ascending :
  assert property (slot_valid && $past(slot_valid) |-> slot_ch > $past(slot_ch))
  else $error("rdm_chan: slot order %0d after %0d", slot_ch, $past(slot_ch));

  // Two slots of one channel must be REUSE_GAP cycles apart for the context write-back.
  longint unsigned cycle;
  longint unsigned last_slot[NUM_CH];
  bit              seen_slot[NUM_CH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
        seen_slot[ch] <= 1'b0;
      end
    end else begin
      cycle <= cycle + 1;
      if (slot_valid && 32'(slot_ch) < NUM_CH) begin
        a_reuse_gap :
        assert (!seen_slot[slot_ch] || cycle - last_slot[slot_ch] >= 64'(REUSE_GAP))
        else
          $error(
              "rdm_chan: channel %0d slots %0d cycles apart", slot_ch, cycle - last_slot[slot_ch]
          );
        last_slot[slot_ch] <= cycle;
        seen_slot[slot_ch] <= 1'b1;
      end
    end
  end

  // FIR QUEUE
  a_queue_overflow :
  assert property (!(push && queue_full))
  else $error("rdm_chan: FIR queue overflow at level %0d", queue_level);
  a_queue_underflow :
  assert property (queue_pop |-> queue_valid)
  else $error("rdm_chan: FIR queue underflow");
  a_no_overflow :
  assert property (!overflow)
  else $error("rdm_chan: overflow");

  // COEFFICIENT PORT
  a_host_yields :
  assert property (host_access |-> !coef_read)
  else $error("rdm_chan: host access during a FIR read");
  a_ack_requested :
  assert property (coef_ack |-> coef_req)
  else $error("rdm_chan: coefficient ack with no request");
  a_ack_pulse :
  assert property (coef_ack |=> !coef_ack)
  else $error("rdm_chan: coefficient ack longer than a cycle");

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid)
  else $error("rdm_chan: output valid dropped while stalled");
  a_out_stable :
  assert property (out_valid && !out_ready |=> $stable({out_hdr, out_i, out_q}))
  else $error("rdm_chan: output changed while stalled");
  a_out_range :
  assert property (out_valid |-> 32'(out_hdr.ch) < NUM_CH)
  else $error("rdm_chan: output for channel %0d", out_hdr.ch);
  a_apply_zero :
  assert property (out_valid && out_hdr.kind == KIND_APPLY |-> out_i == 0 && out_q == 0)
  else $error("rdm_chan: marker with data");

  // COVER
  c_overrun :
  cover property (overrun);
  c_stall :
  cover property (out_valid && !out_ready);
  c_host_wait :
  cover property (coef_req && coef_read);
  c_marker_apply :
  cover property (out_valid && out_ready && out_hdr.kind == KIND_APPLY && out_hdr.flush);

endmodule

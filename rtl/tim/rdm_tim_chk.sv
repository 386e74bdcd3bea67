// Assertions bound to the timing recovery unit.
module rdm_tim_chk
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48,
    parameter int unsigned STAGES = 7
) (
    input logic clk,
    input logic rst_n,

    // INPUT LINK
    input logic                    in_valid,
    input logic                    in_ready,
    input item_hdr_t               in_hdr,
    input logic      [ SAMP_W-1:0] in_i,
    input logic      [ SAMP_W-1:0] in_q,
    input logic                    in_present,
    input logic      [LEVEL_W-1:0] in_level,

    // OUTPUT LINK
    input logic                    out_valid,
    input logic                    out_ready,
    input item_hdr_t               out_hdr,
    input logic      [  ISI_W-1:0] out_xm_i,
    input logic      [  ISI_W-1:0] out_xm_q,
    input logic      [  ISI_W-1:0] out_xp_i,
    input logic      [  ISI_W-1:0] out_xp_q,
    input logic                    out_present,
    input logic      [LEVEL_W-1:0] out_level,
    input logic                    out_track,

    // FRAMER FEEDBACK
    input logic       fb_epoch   [NUM_CH],
    input logic [7:0] fb_consumed[NUM_CH],

    // SHADOW PORT
    input logic            shadow_req,
    input logic [CH_W-1:0] shadow_ch,
    input logic [     3:0] shadow_word,
    input logic            shadow_gnt,
    input logic            shadow_rvalid,
    input logic            load_wait,

    // INTERNALS
    input logic [STAGES:1] stage_valid,
    input logic [CH_W-1:0] stage_ch   [STAGES+1],
    input logic            overflow
);

  // Properties are checked from the second edge, because flops are not reset until the first.
  logic armed;

  initial begin
    armed = 1'b0;
    repeat (2) @(posedge clk);
    armed = 1'b1;
  end

  // INPUT HANDSHAKE
  a_in_reset :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> !in_ready)
  else $error("rdm_tim: input ready during reset");
  a_in_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    in_valid && !in_ready |=> in_valid && $stable(
      in_hdr
  ) && $stable(
      in_i
  ) && $stable(
      in_q
  ) && $stable(
      in_present
  ) && $stable(
      in_level
  ))
  else $error("rdm_tim: input item changed while stalled");
  a_in_channel :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    in_valid |-> 32'(in_hdr.ch) < NUM_CH)
  else $error("rdm_tim: input channel %0d past NUM_CH", in_hdr.ch);

  // OUTPUT HANDSHAKE
  a_out_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_hdr
  ) && $stable(
      out_xm_i
  ) && $stable(
      out_xm_q
  ) && $stable(
      out_xp_i
  ) && $stable(
      out_xp_q
  ) && $stable(
      out_present
  ) && $stable(
      out_level
  ) && $stable(
      out_track
  ))
  else $error("rdm_tim: output item changed while stalled");

  // SHADOW PORT
  a_shadow_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
    shadow_req && !shadow_gnt |=> shadow_req && $stable(
      shadow_ch
  ) && $stable(
      shadow_word
  ))
  else $error("rdm_tim: shadow request dropped before grant");
  a_shadow_rvalid :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) shadow_rvalid |-> load_wait)
  else $error("rdm_tim: shadow data without a granted request");

  // OUTPUT QUEUE
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !overflow)
  else $error("rdm_tim: output queue overflow");

  // ONE ITEM PER CHANNEL IN FLIGHT
  logic shared_channel;

  always_comb begin
    shared_channel = 1'b0;
    for (int first = 1; first <= STAGES; first++) begin
      for (int second = first + 1; second <= STAGES; second++) begin
        if (stage_valid[first] && stage_valid[second] && stage_ch[first] == stage_ch[second]) begin
          shared_channel = 1'b1;
        end
      end
    end
  end

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !shared_channel)
  else $error("rdm_tim: two items of one channel in the pipeline");

  // FEEDBACK RULE
  // Symbol j of a channel may leave only when the framer has consumed symbol j - F_DELAY
  // in the same configuration. Symbol counts and epochs are rebuilt here from the output.
  localparam int unsigned ADDR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  logic [       7:0] sent     [NUM_CH];
  logic              past_f   [NUM_CH];
  logic              epoch    [NUM_CH];
  logic [ADDR_W-1:0] out_addr;
  logic              out_take;
  logic              early;
  logic [       7:0] lead;

  assign out_addr = out_hdr.ch[ADDR_W-1:0];
  assign out_take = out_valid && out_ready;
  assign lead = sent[out_addr] - fb_consumed[out_addr];
  assign early    = out_take && out_hdr.kind == KIND_DATA && past_f[out_addr] &&
      (fb_epoch[out_addr] != epoch[out_addr] || lead >= 8'(F_DELAY));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        sent[ch]   <= '0;
        past_f[ch] <= 1'b0;
        epoch[ch]  <= 1'b0;
      end
    end else if (out_take) begin
      if (out_hdr.kind == KIND_APPLY) begin
        sent[out_addr]   <= '0;
        past_f[out_addr] <= 1'b0;
        epoch[out_addr]  <= !epoch[out_addr];
      end else begin
        sent[out_addr]   <= sent[out_addr] + 1'b1;
        past_f[out_addr] <= past_f[out_addr] || sent[out_addr] == 8'(F_DELAY - 1);
      end
    end
  end

  a_feedback :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !early)
  else
    $error(
        "rdm_tim: channel %0d symbol %0d left before the framer consumed its predecessor",
        out_hdr.ch,
        sent[out_addr]
    );

  c_feedback_close :
  cover property (@(posedge clk) disable iff (!armed || !rst_n)
    out_take && out_hdr.kind == KIND_DATA && past_f[out_addr] && lead == 8'(F_DELAY - 1));

endmodule

// Assertions on the power detector's handshakes and queue.
module rdm_pwr_chk
  import rdm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   out_valid,
    input logic                   out_ready,
    input item_hdr_t              out_hdr,
    input logic      [SAMP_W-1:0] out_i,
    input logic      [SAMP_W-1:0] out_q,
    input logic                   out_present,
    input logic                   shadow_req,
    input logic                   shadow_gnt,
    input logic      [  CH_W-1:0] shadow_ch,
    input logic      [       3:0] shadow_word,
    input logic                   overflow
);

  // OUTPUT HANDSHAKE
  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid;
  endproperty
  assert property (p_valid_held);

  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
        {out_hdr, out_i, out_q, out_present}
    );
  endproperty
  assert property (p_payload_stable);

  // SHADOW REQUEST
  property p_req_held;
    @(posedge clk) disable iff (!rst_n) shadow_req && !shadow_gnt |=> shadow_req && $stable(
        {shadow_ch, shadow_word}
    );
  endproperty
  assert property (p_req_held);

  // QUEUE
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) !overflow;
  endproperty
  assert property (p_no_overflow);

endmodule

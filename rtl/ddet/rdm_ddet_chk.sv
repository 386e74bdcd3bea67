// Assertions on the differential detector's handshakes and queue.
module rdm_ddet_chk
  import rdm_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   in_valid,
    input logic                   in_ready,
    input item_hdr_t              in_hdr,
    input logic                   out_valid,
    input logic                   out_ready,
    input item_hdr_t              out_hdr,
    input logic      [SOFT_W-1:0] out_soft_i,
    input logic      [SOFT_W-1:0] out_soft_q,
    input logic                   out_present,
    input logic                   overflow
);

  // OUTPUT HANDSHAKE
  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid;
  endproperty
  assert property (p_valid_held);

  property p_payload_stable;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
        {out_hdr, out_soft_i, out_soft_q, out_present}
    );
  endproperty
  assert property (p_payload_stable);

  // SOFT RANGE
  property p_soft_symmetric;
    @(posedge clk) disable iff (!rst_n) out_valid |-> ($signed(
        out_soft_i
    ) != -64) && ($signed(
        out_soft_q
    ) != -64);
  endproperty
  assert property (p_soft_symmetric);

  // MARKERS CARRY NO DATA
  property p_marker_clean;
    @(posedge clk) disable iff (!rst_n)
      out_valid && out_hdr.kind == KIND_APPLY |-> out_soft_i == '0 && out_soft_q == '0;
  endproperty
  assert property (p_marker_clean);

  // ITEMS IN EQUAL ITEMS OUT
  int unsigned items_in;
  int unsigned items_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      items_in  <= 0;
      items_out <= 0;
    end else begin
      items_in  <= items_in + 32'(in_valid && in_ready);
      items_out <= items_out + 32'(out_valid && out_ready);
    end
  end

  property p_no_creation;
    @(posedge clk) disable iff (!rst_n) items_out <= items_in;
  endproperty
  assert property (p_no_creation);

  // QUEUE
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) !overflow;
  endproperty
  assert property (p_no_overflow);

  wire unused_in_hdr = ^in_hdr;

endmodule

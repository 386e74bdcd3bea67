// Assertions bound to the output unit.
module rdm_out_chk #(
    parameter  int unsigned NUM_CH     = 48,
    parameter  int unsigned PAGE_CNT_W = 10,
    parameter  int unsigned PAGES      = 512,
    localparam int unsigned PAGE_W     = $clog2(PAGES)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      in_valid,
    input logic                                      in_ready,
    input rdm_pkg::item_hdr_t                        in_hdr,
    input rdm_pkg::oitem_e                           in_item,
    input logic                                      m_axis_tvalid,
    input logic                                      m_axis_tready,
    input logic               [                31:0] m_axis_tdata,
    input logic               [rdm_pkg::TUSER_W-1:0] m_axis_tuser,
    input logic                                      m_axis_tlast,
    input logic                                      overflow,
    input logic                                      s1_valid,
    input logic                                      s1_is_data,
    input rdm_pkg::oitem_e                           s1_item,
    input logic                                      st_open,
    input logic                                      st_drop,
    input logic                                      release_valid,
    input logic                                      release_ready,
    input logic               [      PAGE_CNT_W-1:0] release_held,
    input logic                                      splice_valid,
    input logic               [      PAGE_CNT_W-1:0] splice_pages,
    input logic               [      PAGE_CNT_W-1:0] s1_held,
    input logic               [      PAGE_CNT_W-1:0] held         [NUM_CH],
    input logic               [            PAGE_W:0] free_pages,
    input logic               [ $clog2(PAGES+4)-1:0] burst_count
);

  import rdm_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // INPUT NEVER WAITS
  a_ready_high :
  assert property ($past(rst_n) |-> in_ready)
  else $error("rdm_out: in.ready low out of reset");

  // OUTPUT STREAM RULES
  a_valid_held :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid)
  else $error("rdm_out: m_axis_tvalid dropped before TREADY");

  a_payload_stable :
  assert property (m_axis_tvalid && !m_axis_tready |=> $stable(
      {m_axis_tdata, m_axis_tuser, m_axis_tlast}
  ))
  else $error("rdm_out: m_axis payload changed while stalled");

  a_last_is_end :
  assert property (m_axis_tvalid |-> (m_axis_tlast == m_axis_tuser[7]))
  else $error("rdm_out: TLAST and TUSER end differ");

  // QUEUES AND POOL
  a_no_overflow :
  assert property (!overflow)
  else $error("rdm_out: internal queue overflow or pool exhausted under quota");

  a_release_held :
  assert property (release_valid && release_ready |-> release_held != '0)
  else $error("rdm_out: drained page from a channel that holds none");

  a_splice_held :
  assert property (splice_valid |-> s1_held >= splice_pages)
  else $error("rdm_out: dropped burst larger than the pages held");

  // Every page is either free or held by exactly one channel.
  int unsigned held_total;

  always_comb begin
    held_total = 0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      held_total += 32'(held[ch]);
    end
  end

  a_pages_conserved :
  assert property (32'(free_pages) + held_total == PAGES)
  else $error("rdm_out: %0d free and %0d held pages, pool has %0d", free_pages, held_total, PAGES);

  a_burst_queue_bound :
  assert property (32'(burst_count) <= PAGES)
  else $error("rdm_out: burst queue holds more bursts than pages");

  // ITEM ORDER PER CHANNEL
  a_open_when_idle :
  assert property (s1_valid && s1_is_data && s1_item == OITEM_OPEN |-> !st_open && !st_drop)
  else $error("rdm_out: OPEN inside a burst");

  a_pay_in_burst :
  assert property (s1_valid && s1_is_data && s1_item != OITEM_OPEN |-> st_open || st_drop)
  else $error("rdm_out: PAY or CLOSE outside a burst");

  a_apply_outside :
  assert property (s1_valid && !s1_is_data |-> !st_open && !st_drop)
  else $error("rdm_out: APPLY marker inside an open burst");

  a_input_known :
  assert property (in_valid |-> !$isunknown({in_hdr, in_item}))
  else $error("rdm_out: unknown item header");

endmodule

// Cover points of the output stream.
module rdm_out_cov
  import rdm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       m_axis_tvalid,
    input logic       m_axis_tready,
    input logic       m_axis_tlast,
    input logic       start,           // TUSER start: the status word
    input logic       fade,            // TUSER fade
    input end_cause_e status_cause,
    input logic       status_dropped,
    input logic       drop_open,       // an OPEN finds no room
    input logic       drop_inside      // a burst loses its room part way
);

  localparam int unsigned STALL_CYCLES = 64;  // TREADY low with a word waiting

  logic status_word;

  assign status_word = m_axis_tvalid && m_axis_tready && start;

  // END CAUSES
  c_cause_normal :
  cover property (@(posedge clk) disable iff (!rst_n) status_word && status_cause == END_NORMAL);
  c_cause_no_postamble :
  cover property (@(posedge clk) disable iff (!rst_n) status_word && status_cause == END_NO_POSTAMBLE);
  c_cause_lost :
  cover property (@(posedge clk) disable iff (!rst_n) status_word && status_cause == END_LOST);
  c_cause_truncated :
  cover property (@(posedge clk) disable iff (!rst_n) status_word && status_cause == END_TRUNCATED);

  // SHORT AND LONG PACKETS
  c_status_only :
  cover property (@(posedge clk) disable iff (!rst_n) status_word && m_axis_tlast);
  c_payload_fade :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && !start && fade);

  // DROPS
  c_drop_at_open :
  cover property (@(posedge clk) disable iff (!rst_n) drop_open);
  c_drop_inside :
  cover property (@(posedge clk) disable iff (!rst_n) drop_inside);
  c_drop_reported :
  cover property (@(posedge clk) disable iff (!rst_n) status_word && status_dropped);
  c_stall_released :
  cover property (@(posedge clk) disable iff (!rst_n)
      (m_axis_tvalid && !m_axis_tready) [* STALL_CYCLES] ##1 (m_axis_tvalid && m_axis_tready));

endmodule

bind rdm_out rdm_out_cov u_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tlast  (m_axis_tlast),
    .start         (m_axis_tuser[6]),
    .fade          (m_axis_tuser[9]),
    .status_cause  (rdm_pkg::end_cause_e'(m_axis_tdata[23:22])),
    .status_dropped(m_axis_tdata[24]),
    .drop_open     (do_drop && s1_item == rdm_pkg::OITEM_OPEN),
    .drop_inside   (do_drop && s1_item != rdm_pkg::OITEM_OPEN)
);

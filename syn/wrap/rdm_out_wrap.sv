// Output stage with its interfaces brought out as flat ports for layout.
module rdm_out_wrap
  import rdm_pkg::*;
#(
    parameter  int unsigned NUM_CH     = 48,
    parameter  int unsigned POOL_WORDS = 8192,
    localparam int unsigned PAGE_CNT_W = 10
) (
    input logic clk,
    input logic rst_n,

    // FROM DECODER
    input  logic             in_valid,
    output logic             in_ready,
    input  item_hdr_t        in_hdr,
    input  oitem_e           in_item,
    input  logic       [1:0] in_bits,
    input  logic             in_fade,
    input  logic             in_mismatch,
    input  end_cause_e       in_cause,

    // BURST OUTPUT
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,
    output logic [       31:0] m_axis_tdata,
    output logic [TUSER_W-1:0] m_axis_tuser,
    output logic               m_axis_tlast,

    // CONTROL LINK
    input  logic       [NUM_CH-1:0][PAGE_CNT_W-1:0] ctl_quota,
    output logic       [NUM_CH-1:0][PAGE_CNT_W-1:0] ctl_held,
    output logic                                    ctl_retire_valid,
    output logic       [  CH_W-1:0]                 ctl_retire_ch,
    output logic                                    ctl_drop_valid,
    output logic       [  CH_W-1:0]                 ctl_drop_ch,
    output logic                                    ctl_deliver_valid,
    output logic       [  CH_W-1:0]                 ctl_deliver_ch,
    output logic                                    ctl_close_valid,
    output logic       [  CH_W-1:0]                 ctl_close_ch,
    output end_cause_e                              ctl_close_cause,

    output logic overflow
);

  rdm_dec_out_if in_link ();
  rdm_overflow_if overflow_link ();
  rdm_out_ctl_if #(
      .NUM_CH    (NUM_CH),
      .PAGE_CNT_W(PAGE_CNT_W)
  ) ctl_link ();

  assign in_link.valid    = in_valid;
  assign in_link.hdr      = in_hdr;
  assign in_link.item     = in_item;
  assign in_link.bits     = in_bits;
  assign in_link.fade     = in_fade;
  assign in_link.mismatch = in_mismatch;
  assign in_link.cause    = in_cause;
  assign in_ready         = in_link.ready;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_pages
    assign ctl_link.quota[c] = ctl_quota[c];
    assign ctl_held[c]       = ctl_link.held[c];
  end

  assign ctl_retire_valid  = ctl_link.retire_valid;
  assign ctl_retire_ch     = ctl_link.retire_ch;
  assign ctl_drop_valid    = ctl_link.drop_valid;
  assign ctl_drop_ch       = ctl_link.drop_ch;
  assign ctl_deliver_valid = ctl_link.deliver_valid;
  assign ctl_deliver_ch    = ctl_link.deliver_ch;
  assign ctl_close_valid   = ctl_link.close_valid;
  assign ctl_close_ch      = ctl_link.close_ch;
  assign ctl_close_cause   = ctl_link.close_cause;

  rdm_out #(
      .NUM_CH    (NUM_CH),
      .POOL_WORDS(POOL_WORDS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (in_link.sink),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .ctl          (ctl_link.out),
      .overflow     (overflow_link.out)
  );

  assign overflow = overflow_link.out_flag;

endmodule

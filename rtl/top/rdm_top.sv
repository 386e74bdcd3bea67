// Multichannel burst demodulator top level with flat ports.
module rdm_top
  import rdm_pkg::*;
#(
`ifdef RDM_BUILD_SMALL
    parameter int unsigned NUM_CH      = 8,
    parameter int unsigned RATE_BUDGET = 16,
    parameter int unsigned POOL_WORDS  = 2048
`else
    parameter int unsigned NUM_CH      = 48,
    parameter int unsigned RATE_BUDGET = 96,
    parameter int unsigned POOL_WORDS  = 8192
`endif
) (
    input logic clk,
    input logic rst_n,

    // SAMPLE INPUT
    input logic        s_axis_tvalid,
    input logic [31:0] s_axis_tdata,

    // BURST OUTPUT
    output logic               m_axis_tvalid,
    input  logic               m_axis_tready,
    output logic [       31:0] m_axis_tdata,
    output logic [TUSER_W-1:0] m_axis_tuser,
    output logic               m_axis_tlast,

    // CONFIGURATION
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,
    output logic        irq
);

  localparam int unsigned PAGE_CNT_W = 10;

  // LINKS
  rdm_chan_pwr_if chan_pwr ();
  rdm_pwr_tim_if pwr_tim ();
  rdm_tim_ddet_if tim_ddet ();
  rdm_ddet_frm_if ddet_frm ();
  rdm_frm_dec_if frm_dec ();
  rdm_dec_out_if dec_out ();
  rdm_dil_rd_if dil ();

  // CONTROL PATHS
  rdm_sched_if #(.NUM_CH(NUM_CH)) sched ();
  rdm_coef_if coef ();
  rdm_burst_fb_if #(.NUM_CH(NUM_CH)) burst_fb ();
  rdm_park_if #(.NUM_CH(NUM_CH)) park ();
  rdm_frm_evt_if frm_evt ();
  rdm_out_ctl_if #(
      .NUM_CH    (NUM_CH),
      .PAGE_CNT_W(PAGE_CNT_W)
  ) out_ctl ();
  rdm_shadow_rd_if shadow_pwr ();
  rdm_shadow_rd_if shadow_tim ();
  rdm_shadow_rd_if shadow_frm ();
  rdm_overflow_if overflow ();

  // CHANNELIZER
  rdm_chan #(
      .NUM_CH(NUM_CH)
  ) u_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .sched        (sched.chan),
      .coef         (coef.ram),
      .out          (chan_pwr.source),
      .overflow     (overflow.chan)
  );

  // POWER AND FADE DETECTOR
  rdm_pwr #(
      .NUM_CH(NUM_CH)
  ) u_pwr (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (chan_pwr.sink),
      .out     (pwr_tim.source),
      .shadow  (shadow_pwr.client),
      .overflow(overflow.pwr)
  );

  // TIMING RECOVERY
  rdm_tim #(
      .NUM_CH(NUM_CH)
  ) u_tim (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (pwr_tim.sink),
      .out     (tim_ddet.source),
      .fb      (burst_fb.timing),
      .shadow  (shadow_tim.client),
      .overflow(overflow.tim)
  );

  // DOPPLER AND DIFFERENTIAL DETECTOR
  rdm_ddet #(
      .NUM_CH(NUM_CH)
  ) u_ddet (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (tim_ddet.sink),
      .out     (ddet_frm.source),
      .overflow(overflow.ddet)
  );

  // BURST FRAMER
  rdm_frm #(
      .NUM_CH(NUM_CH)
  ) u_frm (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (ddet_frm.sink),
      .out     (frm_dec.source),
      .dil     (dil.owner),
      .fb      (burst_fb.framer),
      .park    (park.framer),
      .evt     (frm_evt.framer),
      .shadow  (shadow_frm.client),
      .overflow(overflow.frm)
  );

  // TCM VITERBI DECODER
  rdm_dec #(
      .NUM_CH(NUM_CH)
  ) u_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (frm_dec.sink),
      .dil     (dil.reader),
      .out     (dec_out.source),
      .overflow(overflow.dec)
  );

  // OUTPUT
  rdm_out #(
      .NUM_CH    (NUM_CH),
      .POOL_WORDS(POOL_WORDS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (dec_out.sink),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .ctl          (out_ctl.out),
      .overflow     (overflow.out)
  );

  // CONTROL
  rdm_ctrl #(
      .NUM_CH     (NUM_CH),
      .RATE_BUDGET(RATE_BUDGET),
      .POOL_WORDS (POOL_WORDS)
  ) u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .psel      (psel),
      .penable   (penable),
      .pwrite    (pwrite),
      .paddr     (paddr),
      .pwdata    (pwdata),
      .pstrb     (pstrb),
      .pprot     (pprot),
      .prdata    (prdata),
      .pready    (pready),
      .pslverr   (pslverr),
      .irq       (irq),
      .sched     (sched.ctrl),
      .coef      (coef.host),
      .park      (park.ctrl),
      .outc      (out_ctl.ctrl),
      .evt       (frm_evt.ctrl),
      .shadow_pwr(shadow_pwr.server),
      .shadow_tim(shadow_tim.server),
      .shadow_frm(shadow_frm.server),
      .overflow  (overflow.ctrl)
  );

endmodule

// Random-access demodulator top level with flat ports.
module rdm_ra_top
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
#(
`ifdef RDM_RA_BUILD_SMALL
    parameter int unsigned NUM_CAR    = 1,
    parameter int unsigned POOL_WORDS = 512,
    parameter int unsigned RA_BANKS   = 2
`else
    parameter int unsigned NUM_CAR    = 4,
    parameter int unsigned POOL_WORDS = 2048,
    parameter int unsigned RA_BANKS   = 4
`endif
) (
    input logic clk,
    input logic rst_n,

    // SAMPLE INPUT
    input logic        s_axis_tvalid,
    input logic [31:0] s_axis_tdata,
    input logic [ 0:0] s_axis_tuser,   // frame mark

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
  rdm_chan_pwr_if chan_fcol ();
  rdm_ra_wr_if collect_wr ();
  rdm_ra_frame_if #(.NUM_CAR(NUM_CAR)) frame ();
  rdm_ra_fs_sel_if fs_sel ();
  rdm_ra_fs_if fs_det ();
  rdm_ra_fs_if fs_dem ();
  rdm_ra_fs_if fs_can ();
  rdm_ra_visit_if visit ();
  rdm_ra_dem_if dem_cmd ();
  rdm_frm_dec_if dem_dec ();
  rdm_dil_rd_if dil ();
  rdm_dec_out_if dec_acc ();
  rdm_dec_out_if acc_out ();
  rdm_ra_acc_if acc_ctx ();
  rdm_ra_can_if can_cmd ();

  // CONTROL PATHS
  rdm_sched_if #(.NUM_CH(NUM_CAR)) sched ();
  rdm_coef_if coef ();
  rdm_out_ctl_if #(
      .NUM_CH    (NUM_CAR),
      .PAGE_CNT_W(PAGE_CNT_W)
  ) out_ctl ();
  rdm_overflow_if overflow ();
  rdm_ra_mark_if mark ();
  rdm_ra_cfg_if #(.NUM_CAR(NUM_CAR)) cfg ();
  rdm_ra_seq_ctl_if #(.NUM_CAR(NUM_CAR)) seq_ctl ();
  rdm_ra_evt_if evt ();

  // The demodulator's receiver units are not in this block, so their flags stay low.
  assign overflow.pwr_flag  = 1'b0;
  assign overflow.tim_flag  = 1'b0;
  assign overflow.ddet_flag = 1'b0;
  assign overflow.frm_flag  = 1'b0;

  // CHANNELIZER
  rdm_chan #(
      .NUM_CH(NUM_CAR)
  ) u_chan (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .sched        (sched.chan),
      .coef         (coef.ram),
      .out          (chan_fcol.source),
      .overflow     (overflow.chan)
  );

  // FRAME COLLECTOR
  rdm_ra_fcol #(
      .NUM_CAR(NUM_CAR)
  ) u_fcol (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (chan_fcol.sink),
      .mark (mark.fcol),
      .cfg  (cfg.fcol),
      .wr   (collect_wr.fcol),
      .frame(frame.fcol),
      .evt  (evt.fcol)
  );

  // FRAME STORE
  rdm_ra_fbuf #(
      .NUM_CAR(NUM_CAR)
  ) u_fbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .wr   (collect_wr.fbuf),
      .sel  (fs_sel.fbuf),
      .det  (fs_det.store),
      .dem  (fs_dem.store),
      .can  (fs_can.store)
  );

  // SIC SEQUENCER
  rdm_ra_seq #(
      .NUM_CAR(NUM_CAR)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame.seq),
      .sel  (fs_sel.seq),
      .visit(visit.seq),
      .dem  (dem_cmd.seq),
      .acc  (acc_ctx.seq),
      .can  (can_cmd.seq),
      .ctl  (seq_ctl.seq)
  );

  // DETECTOR
  rdm_ra_det u_det (
      .clk  (clk),
      .rst_n(rst_n),
      .visit(visit.det),
      .fs   (fs_det.user)
  );

  // BURST DEMODULATOR
  rdm_ra_dem u_dem (
      .clk  (clk),
      .rst_n(rst_n),
      .cmd  (dem_cmd.dem),
      .fs   (fs_dem.user),
      .dec  (dem_dec.source),
      .dil  (dil.owner)
  );

  // DECODER
  rdm_dec #(
      .NUM_CH(NUM_CAR)
  ) u_dec (
      .clk     (clk),
      .rst_n   (rst_n),
      .in      (dem_dec.sink),
      .dil     (dil.reader),
      .out     (dec_acc.source),
      .overflow(overflow.dec)
  );

  // ACCEPTOR
  rdm_ra_acc #(
      .NUM_CAR(NUM_CAR)
  ) u_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .dec  (dec_acc.sink),
      .out  (acc_out.source),
      .acc  (acc_ctx.acc),
      .can  (can_cmd.acc),
      .evt  (evt.acc)
  );

  // CANCELLER
  rdm_ra_can u_can (
      .clk  (clk),
      .rst_n(rst_n),
      .car  (fs_sel.car),
      .cmd  (can_cmd.can),
      .fs   (fs_can.user),
      .evt  (evt.can)
  );

  // OUTPUT
  rdm_out #(
      .NUM_CH    (NUM_CAR),
      .POOL_WORDS(POOL_WORDS)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .in           (acc_out.sink),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .ctl          (out_ctl.out),
      .overflow     (overflow.out)
  );

  // CONTROL
  rdm_ra_ctrl #(
      .NUM_CAR   (NUM_CAR),
      .POOL_WORDS(POOL_WORDS),
      .RA_BANKS  (RA_BANKS)
  ) u_ctrl (
      .clk              (clk),
      .rst_n            (rst_n),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .irq              (irq),
      .s_axis_tuser_mark(s_axis_tvalid & s_axis_tuser[0]),
      .sched            (sched.ctrl),
      .coef             (coef.host),
      .out_ctl          (out_ctl.ctrl),
      .overflow         (overflow.ctrl),
      .mark             (mark.ctrl),
      .cfg              (cfg.ctrl),
      .seq              (seq_ctl.ctrl),
      .evt              (evt.ctrl)
  );

endmodule

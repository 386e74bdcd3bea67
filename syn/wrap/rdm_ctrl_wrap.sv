// Control unit with its interfaces brought out as flat ports for layout.
module rdm_ctrl_wrap
  import rdm_pkg::*;
#(
    parameter  int unsigned NUM_CH      = 48,
    parameter  int unsigned RATE_BUDGET = 96,
    parameter  int unsigned POOL_WORDS  = 8192,
    localparam int unsigned PAGE_CNT_W  = 10
) (
    input logic clk,
    input logic rst_n,

    // APB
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
    output logic        irq,

    // SCHEDULE TO CHANNELIZER
    input  logic                           sched_sample_valid,
    input  logic                           sched_overrun,
    input  logic                           sched_inject_valid,
    input  logic [   CH_W-1:0]             sched_inject_ch,
    output logic [COUNT_W-1:0]             sched_sample_count,
    output logic [ NUM_CH-1:0]             sched_active_en,
    output logic [ NUM_CH-1:0]             sched_inject_due,
    output logic [ NUM_CH-1:0]             sched_inject_flush,
    output logic [ NUM_CH-1:0]             sched_pend_en,
    output logic [ NUM_CH-1:0][       1:0] sched_pend_rate,
    output logic [ NUM_CH-1:0][BANK_W-1:0] sched_pend_bank,
    output logic [ NUM_CH-1:0][      31:0] sched_pend_freq,

    // COEFFICIENT ACCESS
    output logic                     coef_req,
    output logic                     coef_write,
    output logic        [BANK_W-1:0] coef_bank,
    output logic        [       5:0] coef_tap,
    output logic signed [COEF_W-1:0] coef_wdata,
    input  logic                     coef_ack,
    input  logic signed [COEF_W-1:0] coef_rdata,

    // PARK HANDSHAKE
    output logic [ NUM_CH-1:0]              park_req,
    output logic [ NUM_CH-1:0][STAMP_W-1:0] park_commit_stamp,
    input  logic                            park_report_valid,
    input  logic [   CH_W-1:0]              park_report_ch,
    input  logic [STAMP_W-1:0]              park_report_stamp,

    // OUTPUT LINK
    output logic       [NUM_CH-1:0][PAGE_CNT_W-1:0] outc_quota,
    input  logic       [NUM_CH-1:0][PAGE_CNT_W-1:0] outc_held,
    input  logic                                    outc_retire_valid,
    input  logic       [  CH_W-1:0]                 outc_retire_ch,
    input  logic                                    outc_drop_valid,
    input  logic       [  CH_W-1:0]                 outc_drop_ch,
    input  logic                                    outc_deliver_valid,
    input  logic       [  CH_W-1:0]                 outc_deliver_ch,
    input  logic                                    outc_close_valid,
    input  logic       [  CH_W-1:0]                 outc_close_ch,
    input  end_cause_e                              outc_close_cause,

    // FADE EVENTS
    input logic            evt_fade_onset,
    input logic [CH_W-1:0] evt_fade_ch,

    // SHADOW READS
    input  logic [2:0]           shadow_req,     // pwr, tim, frm
    input  logic [2:0][CH_W-1:0] shadow_ch,
    input  logic [2:0][     3:0] shadow_word,
    output logic [2:0]           shadow_gnt,
    output logic [2:0]           shadow_rvalid,
    output logic [2:0][    31:0] shadow_rdata,

    input logic [6:0] unit_overflow  // chan, pwr, tim, ddet, frm, dec, out
);

  rdm_sched_if #(.NUM_CH(NUM_CH)) sched_link ();
  rdm_coef_if coef_link ();
  rdm_park_if #(.NUM_CH(NUM_CH)) park_link ();
  rdm_out_ctl_if #(
      .NUM_CH    (NUM_CH),
      .PAGE_CNT_W(PAGE_CNT_W)
  ) outc_link ();
  rdm_frm_evt_if evt_link ();
  rdm_shadow_rd_if shadow_pwr ();
  rdm_shadow_rd_if shadow_tim ();
  rdm_shadow_rd_if shadow_frm ();
  rdm_overflow_if overflow_link ();

  // SCHEDULE
  assign sched_link.sample_valid = sched_sample_valid;
  assign sched_link.overrun      = sched_overrun;
  assign sched_link.inject_valid = sched_inject_valid;
  assign sched_link.inject_ch    = sched_inject_ch;
  assign sched_sample_count      = sched_link.sample_count;
  assign sched_active_en         = sched_link.active_en;
  assign sched_inject_due        = sched_link.inject_due;
  assign sched_inject_flush      = sched_link.inject_flush;
  assign sched_pend_en           = sched_link.pend_en;

  // COEFFICIENTS
  assign coef_req        = coef_link.req;
  assign coef_write      = coef_link.write;
  assign coef_bank       = coef_link.bank;
  assign coef_tap        = coef_link.tap;
  assign coef_wdata      = coef_link.wdata;
  assign coef_link.ack   = coef_ack;
  assign coef_link.rdata = coef_rdata;

  // PARK AND OUTPUT
  assign park_req                = park_link.req;
  assign park_link.report_valid  = park_report_valid;
  assign park_link.report_ch     = park_report_ch;
  assign park_link.report_stamp  = park_report_stamp;
  assign outc_link.retire_valid  = outc_retire_valid;
  assign outc_link.retire_ch     = outc_retire_ch;
  assign outc_link.drop_valid    = outc_drop_valid;
  assign outc_link.drop_ch       = outc_drop_ch;
  assign outc_link.deliver_valid = outc_deliver_valid;
  assign outc_link.deliver_ch    = outc_deliver_ch;
  assign outc_link.close_valid   = outc_close_valid;
  assign outc_link.close_ch      = outc_close_ch;
  assign outc_link.close_cause   = outc_close_cause;
  assign evt_link.fade_onset     = evt_fade_onset;
  assign evt_link.fade_ch        = evt_fade_ch;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    assign sched_pend_rate[c]   = sched_link.pend_rate[c];
    assign sched_pend_bank[c]   = sched_link.pend_bank[c];
    assign sched_pend_freq[c]   = sched_link.pend_freq[c];
    assign park_commit_stamp[c] = park_link.commit_stamp[c];
    assign outc_quota[c]        = outc_link.quota[c];
    assign outc_link.held[c]    = outc_held[c];
  end

  // OVERFLOW FLAGS
  assign {overflow_link.out_flag, overflow_link.dec_flag, overflow_link.frm_flag, overflow_link.ddet_flag,
          overflow_link.tim_flag, overflow_link.pwr_flag, overflow_link.chan_flag} = unit_overflow;

  // SHADOW READS
  assign shadow_pwr.req  = shadow_req[0];
  assign shadow_pwr.ch   = shadow_ch[0];
  assign shadow_pwr.word = shadow_word[0];
  assign shadow_tim.req  = shadow_req[1];
  assign shadow_tim.ch   = shadow_ch[1];
  assign shadow_tim.word = shadow_word[1];
  assign shadow_frm.req  = shadow_req[2];
  assign shadow_frm.ch   = shadow_ch[2];
  assign shadow_frm.word = shadow_word[2];
  assign shadow_gnt      = {shadow_frm.gnt, shadow_tim.gnt, shadow_pwr.gnt};
  assign shadow_rvalid   = {shadow_frm.rvalid, shadow_tim.rvalid, shadow_pwr.rvalid};
  assign shadow_rdata    = {shadow_frm.rdata, shadow_tim.rdata, shadow_pwr.rdata};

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
      .sched     (sched_link.ctrl),
      .coef      (coef_link.host),
      .park      (park_link.ctrl),
      .outc      (outc_link.ctrl),
      .evt       (evt_link.ctrl),
      .shadow_pwr(shadow_pwr.server),
      .shadow_tim(shadow_tim.server),
      .shadow_frm(shadow_frm.server),
      .overflow  (overflow_link.ctrl)
  );

endmodule

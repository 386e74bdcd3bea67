// Random-access control unit with its interfaces brought out as flat ports for layout.
module rdm_ra_ctrl_wrap
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
#(
    parameter  int unsigned NUM_CAR    = 4,
    parameter  int unsigned POOL_WORDS = 2048,
    parameter  int unsigned RA_BANKS   = 4,
    localparam int unsigned PAGE_CNT_W = 10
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

    input logic s_axis_tuser_mark,

    // SCHEDULE TO CHANNELIZER
    input  logic                           sched_sample_valid,
    input  logic                           sched_overrun,
    input  logic                           sched_inject_valid,
    input  logic [   CH_W-1:0]             sched_inject_ch,
    output logic [COUNT_W-1:0]             sched_sample_count,
    output logic [NUM_CAR-1:0]             sched_active_en,
    output logic [NUM_CAR-1:0]             sched_inject_due,
    output logic [NUM_CAR-1:0]             sched_inject_flush,
    output logic [NUM_CAR-1:0]             sched_pend_en,
    output logic [NUM_CAR-1:0][       1:0] sched_pend_rate,
    output logic [NUM_CAR-1:0][BANK_W-1:0] sched_pend_bank,
    output logic [NUM_CAR-1:0][      31:0] sched_pend_freq,

    // COEFFICIENT ACCESS
    output logic                        coef_req,
    output logic                        coef_write,
    output logic        [   BANK_W-1:0] coef_bank,
    output logic        [FIR_TAP_W-1:0] coef_tap,
    output logic signed [   COEF_W-1:0] coef_wdata,
    input  logic                        coef_ack,
    input  logic signed [   COEF_W-1:0] coef_rdata,

    // OUTPUT LINK
    output logic       [NUM_CAR-1:0][PAGE_CNT_W-1:0] outc_quota,
    input  logic       [NUM_CAR-1:0][PAGE_CNT_W-1:0] outc_held,
    input  logic                                     outc_retire_valid,
    input  logic       [   CH_W-1:0]                 outc_retire_ch,
    input  logic                                     outc_drop_valid,
    input  logic       [   CH_W-1:0]                 outc_drop_ch,
    input  logic                                     outc_deliver_valid,
    input  logic       [   CH_W-1:0]                 outc_deliver_ch,
    input  logic                                     outc_close_valid,
    input  logic       [   CH_W-1:0]                 outc_close_ch,
    input  end_cause_e                               outc_close_cause,

    input logic [6:0] unit_overflow,  // chan, pwr, tim, ddet, frm, dec, out

    // FRAME MARKS AND ACTIVE SETS
    output logic                               mark_valid,
    output logic    [COUNT_W-1:0]              mark_stamp,
    output logic    [COUNT_W-1:0]              mark_count,
    output ra_cfg_t [NUM_CAR-1:0]              cfg_set,
    output logic    [NUM_CAR-1:0]              cfg_retune,
    output logic    [NUM_CAR-1:0]              cfg_flush,
    input  logic    [NUM_CAR-1:0]              cfg_collecting,
    input  logic    [NUM_CAR-1:0]              cfg_in_collection,
    input  logic    [NUM_CAR-1:0][COUNT_W-1:0] cfg_last_stamp,

    // SEQUENCER
    output logic          [    NUM_CAR-1:0] seq_flush,
    input  logic          [    NUM_CAR-1:0] seq_busy,
    input  logic                            seq_frame_valid,
    input  logic          [      CAR_W-1:0] seq_frame_car,
    input  logic          [FRAME_NUM_W-1:0] seq_frame_number,
    input  frame_status_e                   seq_frame_status,
    input  logic          [     IMAX_W-1:0] seq_frame_passes,
    input  logic          [            7:0] seq_frame_candidates,
    input  logic          [            7:0] seq_frame_decodes,
    input  logic          [            7:0] seq_frame_errors,
    input  logic          [            7:0] seq_frame_duplicates,

    // COUNTER EVENTS
    input logic                            evt_drop_valid,
    input logic          [      CAR_W-1:0] evt_drop_car,
    input frame_status_e                   evt_drop_status,
    input logic          [FRAME_NUM_W-1:0] evt_drop_number,
    input logic                            evt_store_sat_valid,
    input logic          [      CAR_W-1:0] evt_store_sat_car,
    input logic                            evt_accept_valid,
    input logic          [      CAR_W-1:0] evt_accept_car,
    input acc_outcome_e                    evt_accept_outcome,
    input logic                            evt_cancel_valid,
    input logic          [      CAR_W-1:0] evt_cancel_car,
    input logic                            evt_sub_sat_valid,
    input logic          [      CAR_W-1:0] evt_sub_sat_car
);

  rdm_sched_if #(.NUM_CH(NUM_CAR)) sched_link ();
  rdm_coef_if coef_link ();
  rdm_out_ctl_if #(
      .NUM_CH    (NUM_CAR),
      .PAGE_CNT_W(PAGE_CNT_W)
  ) outc_link ();
  rdm_overflow_if overflow_link ();
  rdm_ra_mark_if mark_link ();
  rdm_ra_cfg_if #(.NUM_CAR(NUM_CAR)) cfg_link ();
  rdm_ra_seq_ctl_if #(.NUM_CAR(NUM_CAR)) seq_link ();
  rdm_ra_evt_if evt_link ();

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

  // OUTPUT
  assign outc_link.retire_valid  = outc_retire_valid;
  assign outc_link.retire_ch     = outc_retire_ch;
  assign outc_link.drop_valid    = outc_drop_valid;
  assign outc_link.drop_ch       = outc_drop_ch;
  assign outc_link.deliver_valid = outc_deliver_valid;
  assign outc_link.deliver_ch    = outc_deliver_ch;
  assign outc_link.close_valid   = outc_close_valid;
  assign outc_link.close_ch      = outc_close_ch;
  assign outc_link.close_cause   = outc_close_cause;

  assign {overflow_link.out_flag, overflow_link.dec_flag, overflow_link.frm_flag, overflow_link.ddet_flag,
          overflow_link.tim_flag, overflow_link.pwr_flag, overflow_link.chan_flag} = unit_overflow;

  // MARKS AND SETS
  assign mark_valid             = mark_link.valid;
  assign mark_stamp             = mark_link.stamp;
  assign mark_count             = mark_link.count;
  assign cfg_retune             = cfg_link.retune;
  assign cfg_flush              = cfg_link.flush;
  assign cfg_link.collecting    = cfg_collecting;
  assign cfg_link.in_collection = cfg_in_collection;

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_car
    assign sched_pend_rate[c]     = sched_link.pend_rate[c];
    assign sched_pend_bank[c]     = sched_link.pend_bank[c];
    assign sched_pend_freq[c]     = sched_link.pend_freq[c];
    assign outc_quota[c]          = outc_link.quota[c];
    assign outc_link.held[c]      = outc_held[c];
    assign cfg_set[c]             = cfg_link.cfg[c];
    assign cfg_link.last_stamp[c] = cfg_last_stamp[c];
  end

  // SEQUENCER
  assign seq_flush                 = seq_link.flush;
  assign seq_link.busy             = seq_busy;
  assign seq_link.frame_valid      = seq_frame_valid;
  assign seq_link.frame_car        = seq_frame_car;
  assign seq_link.frame_number     = seq_frame_number;
  assign seq_link.frame_status     = seq_frame_status;
  assign seq_link.frame_passes     = seq_frame_passes;
  assign seq_link.frame_candidates = seq_frame_candidates;
  assign seq_link.frame_decodes    = seq_frame_decodes;
  assign seq_link.frame_errors     = seq_frame_errors;
  assign seq_link.frame_duplicates = seq_frame_duplicates;

  // EVENTS
  assign evt_link.drop_valid      = evt_drop_valid;
  assign evt_link.drop_car        = evt_drop_car;
  assign evt_link.drop_status     = evt_drop_status;
  assign evt_link.drop_number     = evt_drop_number;
  assign evt_link.store_sat_valid = evt_store_sat_valid;
  assign evt_link.store_sat_car   = evt_store_sat_car;
  assign evt_link.accept_valid    = evt_accept_valid;
  assign evt_link.accept_car      = evt_accept_car;
  assign evt_link.accept_outcome  = evt_accept_outcome;
  assign evt_link.cancel_valid    = evt_cancel_valid;
  assign evt_link.cancel_car      = evt_cancel_car;
  assign evt_link.sub_sat_valid   = evt_sub_sat_valid;
  assign evt_link.sub_sat_car     = evt_sub_sat_car;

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
      .s_axis_tuser_mark(s_axis_tuser_mark),
      .sched            (sched_link.ctrl),
      .coef             (coef_link.host),
      .out_ctl          (outc_link.ctrl),
      .overflow         (overflow_link.ctrl),
      .mark             (mark_link.ctrl),
      .cfg              (cfg_link.ctrl),
      .seq              (seq_link.ctrl),
      .evt              (evt_link.ctrl)
  );

endmodule

// SIC sequencer with its interfaces brought out as flat ports for layout.
module rdm_ra_seq_wrap
  import rdm_ra_pkg::*;
#(
    parameter int unsigned NUM_CAR = 4
) (
    input logic clk,
    input logic rst_n,

    // BANK HAND-OVER
    input  logic    [NUM_CAR-1:0]                  frame_done,
    input  logic    [NUM_CAR-1:0]                  frame_done_bank,
    input  logic    [NUM_CAR-1:0][FRAME_NUM_W-1:0] frame_done_number,
    input  ra_cfg_t [NUM_CAR-1:0]                  frame_done_cfg,
    output logic    [NUM_CAR-1:0]                  frame_release_bank,
    output logic    [NUM_CAR-1:0]                  frame_release_which,

    // FRAME STORE SELECT
    output logic [  CAR_W-1:0] sel_car,
    output logic               sel_bank,
    output logic [FS_ADDR_W:0] sel_length,
    output logic [        1:0] sel_user,

    // SLOT VISITS
    output logic                   visit_valid,
    input  logic                   visit_ready,
    output logic    [   CAR_W-1:0] visit_car,
    output logic    [  SLOT_W-1:0] visit_slot,
    output ra_cfg_t                visit_cfg,
    input  logic                   visit_done,
    input  logic    [         1:0] visit_count,
    input  cand_t   [CAND_MAX-1:0] visit_cand,

    // DEMODULATOR COMMANDS
    output logic                dem_valid,
    input  logic                dem_ready,
    output logic    [CAR_W-1:0] dem_car,
    output cand_t               dem_cand,
    output ra_cfg_t             dem_cfg,
    input  logic                dem_done,

    // ACCEPTOR CONTEXT
    output logic                           acc_start,
    output logic                           acc_frame_start,
    output logic         [      CAR_W-1:0] acc_car,
    output logic         [FRAME_NUM_W-1:0] acc_number,
    output logic         [     SLOT_W-1:0] acc_slot,
    output logic         [     IMAX_W-1:0] acc_pass,
    output cand_t                          acc_cand,
    output ra_cfg_t                        acc_cfg,
    input  logic                           acc_result,
    input  acc_outcome_e                   acc_outcome,
    input  logic                           acc_twin_valid,
    input  logic         [     SLOT_W-1:0] acc_twin_slot,

    // CANCELLER COMMANDS
    output logic                 can_valid,
    input  logic                 can_ready,
    output logic    [SLOT_W-1:0] can_slot,
    output logic                 can_twin_valid,
    output logic    [SLOT_W-1:0] can_twin_slot,
    output cand_t                can_cand,
    output ra_cfg_t              can_cfg,
    input  logic                 can_done,
    input  logic                 can_touch_prev,
    input  logic                 can_touch_next,
    input  logic                 can_twin_touch_prev,
    input  logic                 can_twin_touch_next,
    input  cand_t                can_refined,

    // CONTROL
    input  logic          [    NUM_CAR-1:0] ctl_flush,
    output logic          [    NUM_CAR-1:0] ctl_busy,
    output logic                            ctl_frame_valid,
    output logic          [      CAR_W-1:0] ctl_frame_car,
    output logic          [FRAME_NUM_W-1:0] ctl_frame_number,
    output frame_status_e                   ctl_frame_status,
    output logic          [     IMAX_W-1:0] ctl_frame_passes,
    output logic          [            7:0] ctl_frame_candidates,
    output logic          [            7:0] ctl_frame_decodes,
    output logic          [            7:0] ctl_frame_errors,
    output logic          [            7:0] ctl_frame_duplicates
);

  rdm_ra_frame_if #(.NUM_CAR(NUM_CAR)) frame_link ();
  rdm_ra_fs_sel_if sel_link ();
  rdm_ra_visit_if visit_link ();
  rdm_ra_dem_if dem_link ();
  rdm_ra_acc_if acc_link ();
  rdm_ra_can_if can_link ();
  rdm_ra_seq_ctl_if #(.NUM_CAR(NUM_CAR)) ctl_link ();

  // HAND-OVER
  assign frame_link.done      = frame_done;
  assign frame_link.done_bank = frame_done_bank;
  assign frame_release_bank   = frame_link.release_bank;
  assign frame_release_which  = frame_link.release_which;

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_car
    assign frame_link.done_number[c] = frame_done_number[c];
    assign frame_link.done_cfg[c]    = frame_done_cfg[c];
  end

  // SELECT
  assign sel_car    = sel_link.car;
  assign sel_bank   = sel_link.bank;
  assign sel_length = sel_link.length;
  assign sel_user   = sel_link.user;

  // VISITS
  assign visit_valid      = visit_link.valid;
  assign visit_link.ready = visit_ready;
  assign visit_car        = visit_link.car;
  assign visit_slot       = visit_link.slot;
  assign visit_cfg        = visit_link.cfg;
  assign visit_link.done  = visit_done;
  assign visit_link.count = visit_count;

  for (genvar k = 0; k < CAND_MAX; k++) begin : g_cand
    assign visit_link.cand[k] = visit_cand[k];
  end

  // DEMODULATOR
  assign dem_valid      = dem_link.valid;
  assign dem_link.ready = dem_ready;
  assign dem_car        = dem_link.car;
  assign dem_cand       = dem_link.cand;
  assign dem_cfg        = dem_link.cfg;
  assign dem_link.done  = dem_done;

  // ACCEPTOR
  assign acc_start           = acc_link.start;
  assign acc_frame_start     = acc_link.frame_start;
  assign acc_car             = acc_link.car;
  assign acc_number          = acc_link.number;
  assign acc_slot            = acc_link.slot;
  assign acc_pass            = acc_link.pass;
  assign acc_cand            = acc_link.cand;
  assign acc_cfg             = acc_link.cfg;
  assign acc_link.result     = acc_result;
  assign acc_link.outcome    = acc_outcome;
  assign acc_link.twin_valid = acc_twin_valid;
  assign acc_link.twin_slot  = acc_twin_slot;

  // CANCELLER
  assign can_valid                = can_link.valid;
  assign can_link.ready           = can_ready;
  assign can_slot                 = can_link.slot;
  assign can_twin_valid           = can_link.twin_valid;
  assign can_twin_slot            = can_link.twin_slot;
  assign can_cand                 = can_link.cand;
  assign can_cfg                  = can_link.cfg;
  assign can_link.done            = can_done;
  assign can_link.touch_prev      = can_touch_prev;
  assign can_link.touch_next      = can_touch_next;
  assign can_link.twin_touch_prev = can_twin_touch_prev;
  assign can_link.twin_touch_next = can_twin_touch_next;
  assign can_link.refined         = can_refined;

  // CONTROL
  assign ctl_link.flush       = ctl_flush;
  assign ctl_busy             = ctl_link.busy;
  assign ctl_frame_valid      = ctl_link.frame_valid;
  assign ctl_frame_car        = ctl_link.frame_car;
  assign ctl_frame_number     = ctl_link.frame_number;
  assign ctl_frame_status     = ctl_link.frame_status;
  assign ctl_frame_passes     = ctl_link.frame_passes;
  assign ctl_frame_candidates = ctl_link.frame_candidates;
  assign ctl_frame_decodes    = ctl_link.frame_decodes;
  assign ctl_frame_errors     = ctl_link.frame_errors;
  assign ctl_frame_duplicates = ctl_link.frame_duplicates;

  rdm_ra_seq #(
      .NUM_CAR(NUM_CAR)
  ) u_seq (
      .clk  (clk),
      .rst_n(rst_n),
      .frame(frame_link.seq),
      .sel  (sel_link.seq),
      .visit(visit_link.seq),
      .dem  (dem_link.seq),
      .acc  (acc_link.seq),
      .can  (can_link.seq),
      .ctl  (ctl_link.seq)
  );

endmodule

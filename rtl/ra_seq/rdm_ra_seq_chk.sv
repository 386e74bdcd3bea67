// Assertions bound to the SIC sequencer.
module rdm_ra_seq_chk #(
    parameter int unsigned NUM_CAR = 4,
    parameter int unsigned IF_CAR = 4,  // lanes of the frame and control interfaces
    localparam int unsigned CAR_IDX_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1,
    localparam int unsigned CAR_W = rdm_ra_pkg::CAR_W
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CAR-1:0] done,
    input logic [NUM_CAR-1:0] done_bank,
    input rdm_ra_pkg::ra_cfg_t done_cfg[IF_CAR],
    input logic [IF_CAR-1:0] release_bank,
    input logic [NUM_CAR-1:0] release_which,
    input logic [NUM_CAR-1:0] flush,
    input logic frame_valid,
    input logic [CAR_W-1:0] frame_car,
    input rdm_ra_pkg::frame_status_e frame_status,
    input logic [rdm_ra_pkg::IMAX_W-1:0] frame_passes,
    input logic [CAR_W-1:0] sel_car,
    input logic sel_bank,
    input logic [rdm_ra_pkg::FS_ADDR_W:0] sel_length,
    input logic [1:0] sel_user,
    input logic visit_valid,
    input logic visit_ready,
    input logic [CAR_W-1:0] visit_car,
    input logic [rdm_ra_pkg::SLOT_W-1:0] visit_slot,
    input rdm_ra_pkg::ra_cfg_t visit_cfg,
    input logic visit_done,
    input logic dem_valid,
    input logic dem_ready,
    input rdm_ra_pkg::cand_t dem_cand,
    input logic dem_done,
    input logic acc_start,
    input logic acc_result,
    input rdm_ra_pkg::acc_outcome_e acc_outcome,
    input logic can_valid,
    input logic can_ready,
    input logic [rdm_ra_pkg::SLOT_W-1:0] can_slot,
    input logic can_twin_valid,
    input logic [rdm_ra_pkg::SLOT_W-1:0] can_twin_slot,
    input rdm_ra_pkg::cand_t can_cand,
    input logic can_done,
    input logic [NUM_CAR-1:0] active,  // a frame is in SIC
    input logic [NUM_CAR-1:0] act_bank,
    input logic [NUM_CAR-1:0] act_start,  // a frame enters SIC
    input logic turn,  // a turn begins
    input logic [CAR_IDX_W-1:0] turn_car
);

  import rdm_ra_pkg::*;

  localparam logic [1:0] USER_DET = 2'd0;
  localparam logic [1:0] USER_DEM = 2'd1;
  localparam logic [1:0] USER_CAN = 2'd2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET
  a_quiet_after_reset :
  assert property (disable iff (1'b0) !rst_n |=>
      !visit_valid && !dem_valid && !can_valid && !acc_start && !frame_valid && release_bank == '0)
  else $error("rdm_ra_seq: request or report in the cycle after reset");

  // REQUEST HANDSHAKES
  a_visit_held :
  assert property (visit_valid && !visit_ready |=> visit_valid && $stable(
      {visit_car, visit_slot, visit_cfg}
  ))
  else $error("rdm_ra_seq: visit request changed before it was taken");

  a_dem_held :
  assert property (dem_valid && !dem_ready |=> dem_valid && $stable(dem_cand))
  else $error("rdm_ra_seq: demodulator request changed before it was taken");

  a_can_held :
  assert property (can_valid && !can_ready |=> can_valid && $stable(
      {can_slot, can_twin_valid, can_twin_slot, can_cand}
  ))
  else $error("rdm_ra_seq: canceller request changed before it was taken");

  // OWNER OF THE SIC PORT
  // A unit owns the port from the cycle after its request is taken until its done pulse.
  logic det_busy;
  logic dem_busy;
  logic can_busy;
  logic acc_busy;  // a start waits for its result

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_busy <= 1'b0;
      dem_busy <= 1'b0;
      can_busy <= 1'b0;
      acc_busy <= 1'b0;
    end else begin
      if (visit_valid && visit_ready) det_busy <= 1'b1;
      else if (visit_done) det_busy <= 1'b0;
      if (dem_valid && dem_ready) dem_busy <= 1'b1;
      else if (dem_done) dem_busy <= 1'b0;
      if (can_valid && can_ready) can_busy <= 1'b1;
      else if (can_done) can_busy <= 1'b0;
      if (acc_start) acc_busy <= 1'b1;
      else if (acc_result) acc_busy <= 1'b0;
    end
  end

  a_one_owner :
  assert property ($onehot0({det_busy, dem_busy, can_busy}))
  else $error("rdm_ra_seq: two units own the SIC port");

  a_det_user :
  assert property (det_busy || visit_valid |-> sel_user == USER_DET)
  else $error("rdm_ra_seq: detector runs while the port names another user");

  a_dem_user :
  assert property (dem_busy || dem_valid |-> sel_user == USER_DEM)
  else $error("rdm_ra_seq: demodulator runs while the port names another user");

  a_can_user :
  assert property (can_busy || can_valid |-> sel_user == USER_CAN)
  else $error("rdm_ra_seq: canceller runs while the port names another user");

  a_request_alone :
  assert property (visit_valid || dem_valid || can_valid |-> !det_busy && !dem_busy && !can_busy)
  else $error("rdm_ra_seq: request while another unit owns the port");

  a_select_stable :
  assert property (det_busy || dem_busy || can_busy |-> $stable({sel_car, sel_bank, sel_length}))
  else $error("rdm_ra_seq: SIC port selection changed during a phase");

  a_visit_done_busy :
  assert property (visit_done |-> det_busy)
  else $error("rdm_ra_seq: visit done without a visit");

  a_dem_done_busy :
  assert property (dem_done |-> dem_busy)
  else $error("rdm_ra_seq: demodulator done without a request");

  a_can_done_busy :
  assert property (can_done |-> can_busy)
  else $error("rdm_ra_seq: canceller done without a request");

  // Every candidate is judged before the next one or a cancellation
  a_acc_start_free :
  assert property (acc_start |-> !acc_busy && !det_busy && !can_busy)
  else $error("rdm_ra_seq: candidate started while the previous one is open");

  a_acc_result_busy :
  assert property (acc_result |-> acc_busy)
  else $error("rdm_ra_seq: acceptor result without a candidate");

  acc_outcome_e last_outcome;

  always_ff @(posedge clk) begin
    if (acc_result) begin
      last_outcome <= acc_outcome;
    end
  end

  a_cancel_ok_only :
  assert property (can_valid |-> !acc_busy && last_outcome == ACC_OK)
  else $error("rdm_ra_seq: cancellation of a burst that was not accepted");

  // BANK OWNERSHIP, AND EVERY FRAME LEAVES ONCE
  logic [1:0] held[NUM_CAR];
  ra_cfg_t bank_cfg[NUM_CAR][2];

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[c] <= '0;
      end else begin
        if (release_bank[c]) held[c][release_which[c]] <= 1'b0;
        if (done[c]) held[c][done_bank[c]] <= 1'b1;
      end
      if (done[c]) bank_cfg[c][done_bank[c]] <= done_cfg[c];
    end

    a_take_free :
    assert property (done[c] |-> !held[c][done_bank[c]])
    else $error("rdm_ra_seq: carrier %0d handed a bank the sequencer holds", c);

    a_release_held :
    assert property (release_bank[c] |-> held[c][release_which[c]])
    else $error("rdm_ra_seq: carrier %0d returned a bank it does not hold", c);

    a_release_reported :
    assert property (release_bank[c] == (frame_valid && frame_car == CAR_W'(c)))
    else $error("rdm_ra_seq: carrier %0d bank return and frame report differ", c);

    a_active_held :
    assert property (active[c] |-> held[c][act_bank[c]])
    else $error("rdm_ra_seq: carrier %0d frame in SIC on a bank it does not hold", c);
  end

  for (genvar c = NUM_CAR; c < IF_CAR; c++) begin : g_lane
    a_lane_quiet :
    assert property (!release_bank[c])
    else $error("rdm_ra_seq: bank returned on lane %0d past NUM_CAR", c);
  end

  a_report_status :
  assert property (frame_valid |->
      frame_status inside {FST_DONE, FST_CAPPED, FST_FLUSHED} && frame_passes <= IMAX_W'(IMAX_MAX))
  else $error("rdm_ra_seq: frame report with a collector status or too many passes");

  // PROGRESS
  // A frame leaves SIC within I_MAX·N_S·(step + (NUM_CAR - 1)·S_MAX) cycles of entering it.
  function automatic longint unsigned frame_bound(logic [NS_W-1:0] num_slots,
                                                  logic [LS_W-1:0] slot_len, logic [4:0] rows,
                                                  logic [4:0] cols, logic [IMAX_W-1:0] i_max);
    longint unsigned step;
    step = longint'(step_cycles(int'(slot_len), int'(rows) * int'(cols)));
    return longint'(i_max) * longint'(num_slots) *
        (step + (longint'(NUM_CAR) - 1) * longint'(S_MAX));
  endfunction

  longint unsigned age[NUM_CAR];
  longint unsigned bound[NUM_CAR];
  logic [NUM_CAR-1:0] entered;

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_progress
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entered[c] <= 1'b0;
      end else begin
        entered[c] <= act_start[c];
      end
      if (entered[c]) begin
        age[c] <= 1;
        bound[c] <= frame_bound(
            bank_cfg[c][act_bank[c]].num_slots,
            bank_cfg[c][act_bank[c]].slot_len,
            bank_cfg[c][act_bank[c]].rows,
            bank_cfg[c][act_bank[c]].cols,
            bank_cfg[c][act_bank[c]].i_max
        );
      end else if (active[c]) begin
        age[c] <= age[c] + 1;
      end
    end

    a_frame_bound :
    assert property (active[c] && !entered[c] |-> age[c] <= bound[c])
    else $error("rdm_ra_seq: carrier %0d frame in SIC past its bound of %0d cycles", c, bound[c]);
  end

  // ROUND ROBIN
  // Other carriers' turns since a carrier with a frame in SIC had its own.
  int unsigned passed_over[NUM_CAR];

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_fair
    always_ff @(posedge clk) begin
      if (!rst_n || !active[c] || (turn && turn_car == CAR_IDX_W'(c))) begin
        passed_over[c] <= 0;
      end else if (turn) begin
        passed_over[c] <= passed_over[c] + 1;
      end
    end

    a_round_robin :
    assert property (passed_over[c] <= NUM_CAR - 1)
    else $error("rdm_ra_seq: carrier %0d waited more than NUM_CAR - 1 turns", c);
  end

  // COVER
  c_capped :
  cover property (frame_valid && frame_status == FST_CAPPED);
  c_flushed :
  cover property (frame_valid && frame_status == FST_FLUSHED);
  c_twin_cancel :
  cover property (can_valid && can_ready && can_twin_valid);
  c_flush_during_step :
  cover property (flush != '0 && (det_busy || dem_busy || can_busy));

endmodule

// Frame accounting, SIC port ownership, step budget, progress and round robin of the sequencer.
module rdm_ra_sic_chk #(
    parameter  int unsigned NUM_CAR   = 4,
    parameter  int unsigned IF_CAR    = 4,                                    // interface lanes
    localparam int unsigned CAR_IDX_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1,
    localparam int unsigned CAR_W     = rdm_ra_pkg::CAR_W
) (
    input logic clk,
    input logic rst_n,

    // frame hand-over and return
    input logic                      [                NUM_CAR-1:0] done,
    input logic                      [                NUM_CAR-1:0] done_bank,
    input logic                      [rdm_ra_pkg::FRAME_NUM_W-1:0] done_number  [IF_CAR],
    input rdm_ra_pkg::ra_cfg_t                                     done_cfg     [IF_CAR],
    input logic                      [                 IF_CAR-1:0] release_bank,
    input logic                      [                NUM_CAR-1:0] release_which,
    input logic                                                    frame_valid,
    input logic                      [                  CAR_W-1:0] frame_car,
    input logic                      [rdm_ra_pkg::FRAME_NUM_W-1:0] frame_number,
    input rdm_ra_pkg::frame_status_e                               frame_status,

    // SIC port and its users
    input logic [CAR_W-1:0] sel_car,
    input logic             sel_bank,
    input logic             visit_valid,
    input logic             visit_ready,
    input logic             visit_done,
    input logic             dem_valid,
    input logic             dem_ready,
    input logic             dem_done,
    input logic             acc_result,
    input logic             can_valid,
    input logic             can_ready,
    input logic             can_done,

    // sequencer state
    input logic [          1:0] held       [NUM_CAR],
    input logic [  NUM_CAR-1:0] active,
    input logic [  NUM_CAR-1:0] act_bank,
    input logic [  NUM_CAR-1:0] act_start,
    input logic                 engine_idle,
    input logic                 turn_start,
    input logic [CAR_IDX_W-1:0] turn_car,
    input logic                 turn_last
);

  import rdm_ra_pkg::*;

  // BUDGETS
`ifdef FORMAL
  localparam int unsigned SEQ_CYCLES = rdm_ra_formal_pkg::FORMAL_SEQ_CYCLES;
  localparam int unsigned STEP_MAX = rdm_ra_formal_pkg::FORMAL_STEP_CYCLES;
  localparam int unsigned AGE_W = 16;

  function automatic int unsigned frame_step(logic [LS_W-1:0] slot_len, logic [9:0] block);
    return STEP_MAX;
  endfunction
`else
  localparam int unsigned SEQ_CYCLES = T_SEQ_BASE;
  localparam int unsigned STEP_MAX = S_MAX;
  localparam int unsigned AGE_W = 32;

  function automatic int unsigned frame_step(logic [LS_W-1:0] slot_len, logic [9:0] block);
    return step_cycles(32'(slot_len), 32'(block));
  endfunction
`endif

  localparam int unsigned TURN_W = 8;

  // HANDED FRAMES
  logic [1:0] token[NUM_CAR];  // handed over, not yet reported

  logic [FRAME_NUM_W-1:0] token_number[NUM_CAR][2];

  ra_cfg_t bank_cfg[NUM_CAR][2];
  ra_cfg_t sic_cfg[NUM_CAR];  // snapshot of the frame in SIC

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_token
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        token[c] <= '0;
      end else begin
        if (release_bank[c]) token[c][release_which[c]] <= 1'b0;
        if (done[c]) token[c][done_bank[c]] <= 1'b1;
      end
      if (done[c]) begin
        token_number[c][done_bank[c]] <= done_number[c];
        bank_cfg[c][done_bank[c]]     <= done_cfg[c];
      end
    end
  end

  logic once_bad;
  logic legal_bad;  // a hand-over carries a set outside the register limits

  always_comb begin
    once_bad  = frame_valid && !(frame_status inside {FST_DONE, FST_CAPPED, FST_FLUSHED});
    legal_bad = 1'b0;
    for (int c = 0; c < NUM_CAR; c++) begin
      if (done[c] && token[c][done_bank[c]]) once_bad = 1'b1;
      if (release_bank[c] && !token[c][release_which[c]]) once_bad = 1'b1;
      if (release_bank[c] != (frame_valid && frame_car == CAR_W'(c))) once_bad = 1'b1;
      if (release_bank[c] && frame_number != token_number[c][release_which[c]]) once_bad = 1'b1;
      if (done[c] && !(32'(done_cfg[c].num_slots) inside {[NS_MIN : NS_MAX]} &&
                       32'(done_cfg[c].i_max) inside {[1 : IMAX_MAX]})) begin
        legal_bad = 1'b1;
      end
    end
  end

  // UNIT PHASES
  // A unit owns the SIC port from the cycle after its request is taken to its done pulse. The
  // demodulator phase lasts until the acceptor has judged the candidate too.
  logic det_run;
  logic dem_run;
  logic dem_phase;
  logic dem_seen;
  logic acc_seen;
  logic can_run;
  logic phase_end;
  logic unit_cycle;

  assign phase_end  = (dem_seen || dem_done) && (acc_seen || acc_result);
  assign unit_cycle = det_run || dem_phase || can_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_run   <= 1'b0;
      dem_run   <= 1'b0;
      dem_phase <= 1'b0;
      dem_seen  <= 1'b0;
      acc_seen  <= 1'b0;
      can_run   <= 1'b0;
    end else begin
      if (visit_valid && visit_ready) det_run <= 1'b1;
      else if (visit_done) det_run <= 1'b0;
      if (dem_valid && dem_ready) dem_run <= 1'b1;
      else if (dem_done) dem_run <= 1'b0;
      if (can_valid && can_ready) can_run <= 1'b1;
      else if (can_done) can_run <= 1'b0;

      if (dem_valid && dem_ready) begin
        dem_phase <= 1'b1;
        dem_seen  <= 1'b0;
        acc_seen  <= 1'b0;
      end else if (dem_phase && phase_end) begin
        dem_phase <= 1'b0;
      end else begin
        dem_seen <= dem_seen || dem_done;
        acc_seen <= acc_seen || acc_result;
      end
    end
  end

  // PORT OWNERSHIP
  logic port_used;
  logic port_bad;

  assign port_used = visit_valid || det_run || dem_valid || dem_run || can_valid || can_run;

  always_comb begin
    port_bad = port_used && 32'(sel_car) >= NUM_CAR;
    for (int c = 0; c < NUM_CAR; c++) begin
      if (port_used && sel_car == CAR_W'(c) &&
          !(held[c][sel_bank] && active[c] && act_bank[c] == sel_bank)) begin
        port_bad = 1'b1;
      end
    end
  end

  // STEP BUDGET
  // The sequencer's own cycles in a turn count from its pick cycle, which is the cycle before
  // turn_start.
  logic [TURN_W-1:0] own_cycles;
  logic [       1:0] det_runs;
  logic [       1:0] dem_runs;
  logic [       1:0] can_runs;
  logic [TURN_W-1:0] unit_cycles;
  logic              step_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      own_cycles  <= '0;
      unit_cycles <= '0;
      det_runs    <= '0;
      dem_runs    <= '0;
      can_runs    <= '0;
    end else if (turn_start) begin
      own_cycles  <= TURN_W'(2);
      unit_cycles <= '0;
      det_runs    <= '0;
      dem_runs    <= '0;
      can_runs    <= '0;
    end else if (!engine_idle) begin
      if (!unit_cycle && own_cycles != '1) own_cycles <= own_cycles + 1'b1;
      if (unit_cycle && unit_cycles != '1) unit_cycles <= unit_cycles + 1'b1;
      if (visit_valid && visit_ready && det_runs != '1) det_runs <= det_runs + 1'b1;
      if (dem_valid && dem_ready && dem_runs != '1) dem_runs <= dem_runs + 1'b1;
      if (can_valid && can_ready && can_runs != '1) can_runs <= can_runs + 1'b1;
    end
  end

  assign step_bad = 32'(own_cycles) > SEQ_CYCLES || det_runs > 2'd1 ||
      32'(dem_runs) > CAND_MAX || 32'(can_runs) > CAND_MAX;

  // TURN LENGTH
  // A turn lasts no longer than the step budget of the frame it serves, the units' cycles
  // included. The counters hold the cycles of the turn before the current one.
  int unsigned turn_limit;
  logic        length_bad;

`ifdef FORMAL
  assign turn_limit = rdm_ra_formal_pkg::FORMAL_STEP_CYCLES;
`else
  always_ff @(posedge clk) begin
    if (turn_start) begin
      turn_limit <= frame_step(sic_cfg[turn_car].slot_len,
                               10'(sic_cfg[turn_car].rows) * 10'(sic_cfg[turn_car].cols));
    end
  end
`endif

  assign length_bad = !engine_idle && !turn_start &&
      32'(own_cycles) + 32'(unit_cycles) + 1 > turn_limit;

  // FRAMES IN SIC
  logic [NUM_CAR-1:0] entered;
  logic [AGE_W-1:0] age[NUM_CAR];
  logic [TURN_W-1:0] own_turns[NUM_CAR];
  logic [TURN_W-1:0] passed_over[NUM_CAR];  // other turns since the carrier's own
  logic [NUM_CAR-1:0] own_bad;
  int unsigned bound[NUM_CAR];  // SIC bound of the frame in SIC
  logic [NUM_CAR-1:0] bound_bad;
  logic [NUM_CAR-1:0] fair_bad;
  logic [NUM_CAR-1:0] fair_full;  // an own turn after NUM_CAR - 1 others

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_frame
    logic own_turn;

    assign own_turn   = turn_start && turn_car == CAR_IDX_W'(c);
    assign sic_cfg[c] = bank_cfg[c][act_bank[c]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        entered[c]     <= 1'b0;
        age[c]         <= '0;
        own_turns[c]   <= '0;
        passed_over[c] <= '0;
      end else begin
        entered[c] <= act_start[c];
        if (act_start[c]) begin
          age[c]       <= '0;
          own_turns[c] <= '0;
        end else if (active[c]) begin
          if (age[c] != '1) age[c] <= age[c] + 1'b1;
          if (own_turn && own_turns[c] != '1) own_turns[c] <= own_turns[c] + 1'b1;
        end
        if (!active[c] || own_turn) begin
          passed_over[c] <= '0;
        end else if (turn_start && passed_over[c] != '1) begin
          passed_over[c] <= passed_over[c] + 1'b1;
        end
      end
    end

    assign own_bad[c] = active[c] && !entered[c] &&
        32'(own_turns[c]) > 32'(sic_cfg[c].i_max) * 32'(sic_cfg[c].num_slots);
    assign bound[c] = 32'(sic_cfg[c].i_max) * 32'(sic_cfg[c].num_slots) * (frame_step(
        sic_cfg[c].slot_len, 10'(sic_cfg[c].rows) * 10'(sic_cfg[c].cols)
    ) + (NUM_CAR - 1) * STEP_MAX);
    assign bound_bad[c] = active[c] && !entered[c] && 32'(age[c]) >= bound[c];
    assign fair_bad[c] = 32'(passed_over[c]) > NUM_CAR - 1;
    assign fair_full[c] = own_turn && 32'(passed_over[c]) == NUM_CAR - 1;
  end

`ifdef FORMAL
  // PROOF PROPERTIES
  frame_once :
  assert property (@(posedge clk) disable iff (!rst_n) !once_bad);
  handed_legal :
  assert property (@(posedge clk) disable iff (!rst_n) !legal_bad);
  sic_port_owned :
  assert property (@(posedge clk) disable iff (!rst_n) !port_bad);
  step_budget :
  assert property (@(posedge clk) disable iff (!rst_n) !step_bad);
  turn_length :
  assert property (@(posedge clk) disable iff (!rst_n) !length_bad);
  own_steps :
  assert property (@(posedge clk) disable iff (!rst_n) own_bad == '0);
  sic_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bound_bad == '0);
  round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) fair_bad == '0);

  // REACHABILITY
  cover_capped :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_status == FST_CAPPED);
  cover_flushed :
  cover property (@(posedge clk) disable iff (!rst_n) frame_valid && frame_status == FST_FLUSHED);
  cover_all_in_sic :
  cover property (@(posedge clk) disable iff (!rst_n) active == '1);
  cover_waiting :
  cover property (@(posedge clk) disable iff (!rst_n) held[0] == 2'b11 && active[0]);
  cover_step_full :
  cover property (@(posedge clk) disable iff (!rst_n)
                                  turn_last && 32'(own_cycles) == SEQ_CYCLES - 1 && !unit_cycle);
  cover_fair_full :
  cover property (@(posedge clk) disable iff (!rst_n) fair_full[0]);
`else
  // SIMULATION PROPERTIES
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // FRAMES AND PORT
  frame_once :
  assert property (!once_bad)
  else $error("rdm_ra_seq: frame handed over or reported out of turn, or with a wrong number");

  handed_legal :
  assert property (!legal_bad)
  else $error("rdm_ra_seq: frame handed over with N_S or I_MAX outside the register limits");

  sic_port_owned :
  assert property (!port_bad)
  else
    $error(
        "rdm_ra_seq: SIC port names carrier %0d bank %0d, not its frame in SIC", sel_car, sel_bank
    );

  step_budget :
  assert property (!step_bad)
  else $error("rdm_ra_seq: step took %0d own cycles, over %0d", own_cycles, SEQ_CYCLES);

  turn_length :
  assert property (!length_bad)
  else $error("rdm_ra_seq: turn took %0d cycles, over %0d", own_cycles + unit_cycles, turn_limit);

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_sva
    own_steps :
    assert property (!own_bad[c])
    else $error("rdm_ra_seq: carrier %0d frame took more than I_MAX·N_S turns", c);

    sic_bound :
    assert property (!bound_bad[c])
    else $error("rdm_ra_seq: carrier %0d frame in SIC past its bound of %0d cycles", c, bound[c]);

    round_robin :
    assert property (!fair_bad[c])
    else $error("rdm_ra_seq: carrier %0d waited more than NUM_CAR - 1 turns", c);

    cover_fair_full :
    cover property (fair_full[c]);
  end

  cover_capped :
  cover property (frame_valid && frame_status == FST_CAPPED);
  cover_flushed :
  cover property (frame_valid && frame_status == FST_FLUSHED);
  cover_all_in_sic :
  cover property (active == '1);
  cover_waiting :
  cover property (held[0] == 2'b11 && active[0]);
  cover_step_full :
  cover property (turn_last && 32'(own_cycles) == SEQ_CYCLES - 1 && !unit_cycle);
`endif

endmodule

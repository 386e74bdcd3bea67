// Frame collector and SIC sequencer at two carriers, with free stand-ins for the SIC units.
module rdm_ra_sic_formal #(
    parameter int unsigned NUM_CAR    = 2,
    parameter int unsigned NS_LIMIT   = rdm_ra_pkg::NS_MAX,    // largest N_S the host may set
    parameter int unsigned IMAX_LIMIT = rdm_ra_pkg::IMAX_MAX,  // largest I_MAX the host may set
    parameter int unsigned ITEM_GAP   = 0,                     // least cycles between two items
    parameter int unsigned FLUSH_GAP  = 0,                     // and between two flushes
    parameter bit          HANDED_CUT = 1'b0                   // the collector's hand-over is free
) (
    input logic clk,
    input logic rst_n,

    // channelizer items and frame marks
    input logic                      in_valid,
    input rdm_pkg::item_hdr_t        in_hdr,
    input logic                      mark_valid,
    input logic               [31:0] mark_stamp,
    input logic               [31:0] mark_count,

    // control
    input rdm_ra_pkg::ra_cfg_t               cfg_next[NUM_CAR],
    input logic                [NUM_CAR-1:0] cfg_load,
    input logic                [NUM_CAR-1:0] retune,
    input logic                [NUM_CAR-1:0] flush,

    // detector
    input logic                    det_ready,
    input logic                    det_finish,
    input logic              [1:0] det_count,
    input rdm_ra_pkg::cand_t       det_cand  [rdm_ra_pkg::CAND_MAX],

    // demodulator, decoder and acceptor
    input logic                           dem_ready,
    input logic                           dem_finish,
    input logic                           acc_finish,
    input rdm_ra_pkg::acc_outcome_e       acc_outcome,
    input logic                           acc_twin_valid,
    input logic                     [3:0] acc_twin_slot,

    // canceller
    input logic       can_ready,
    input logic       can_finish,
    input logic [3:0] can_touch
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_formal_pkg::*;

  localparam int unsigned READY_MAX = FORMAL_READY_MAX;
  localparam int unsigned DET_CYCLES = FORMAL_DET_CYCLES;
  localparam int unsigned DEM_CYCLES = FORMAL_DEM_CYCLES;
  localparam int unsigned DEC_CYCLES = FORMAL_DEC_CYCLES;
  localparam int unsigned ACC_CYCLES = FORMAL_ACC_CYCLES;
  localparam int unsigned CAN_CYCLES = FORMAL_CAN_CYCLES;

  // INTERFACES
  // Names follow the top level, so that the ownership checker connects the same way in both.
  rdm_chan_pwr_if chan_out ();
  rdm_ra_mark_if mark ();
  rdm_ra_cfg_if #(.NUM_CAR(NUM_CAR)) cfg ();
  rdm_ra_wr_if collect_wr ();
  rdm_ra_frame_if #(.NUM_CAR(NUM_CAR)) frame ();
  rdm_ra_evt_if evt ();
  rdm_ra_fs_sel_if fs_sel ();
  rdm_ra_visit_if visit ();
  rdm_ra_dem_if dem_cmd ();
  rdm_ra_acc_if acc_ctx ();
  rdm_ra_can_if can_cmd ();
  rdm_ra_seq_ctl_if #(.NUM_CAR(NUM_CAR)) seq_ctl ();

  // UNITS
  rdm_ra_fcol #(
      .NUM_CAR(NUM_CAR)
  ) u_fcol (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (chan_out.sink),
      .mark (mark.fcol),
      .cfg  (cfg.fcol),
      .wr   (collect_wr.fcol),
      .frame(frame.fcol),
      .evt  (evt.fcol)
  );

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

  rdm_ra_own_chk #(
      .NUM_CAR(NUM_CAR)
  ) u_own_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (collect_wr.valid),
      .wr_car   (collect_wr.car),
      .wr_bank  (collect_wr.bank),
      .fcol_held(u_fcol.busy),
      .seq_held (u_seq.held),
      .drop_lost(u_fcol.drop_lost)
  );

  // RESET
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  env_reset :
  assume property (@(posedge clk) rst_n == started);

  // CHANNELIZER AND MARKS
  // Items, stamps and marks are free, which lets any item start a frame. Sample values reach no
  // property and are tied off.
  assign chan_out.valid = in_valid;
  assign chan_out.hdr   = in_hdr;
  assign chan_out.i     = '0;
  assign chan_out.q     = '0;
  assign mark.valid     = mark_valid;
  assign mark.stamp     = mark_stamp;
  assign mark.count     = mark_count;

  env_item_carrier :
  assume property (@(posedge clk) !in_valid || 32'(in_hdr.ch) < NUM_CAR);

  // The proofs take items in every cycle unless ITEM_GAP is set. The channelizer gives a
  // carrier one item in 16 input samples at most, so any gap up to that is legal.
  // A flush is one APB command, so one carrier's flushes are at least two cycles apart.
  for (genvar car = 0; car < NUM_CAR; car++) begin : g_item
    logic [7:0] since;
    logic [7:0] since_flush;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since <= 8'hff;
      end else if (in_valid && 32'(in_hdr.ch) == car) begin
        since <= '0;
      end else if (since != 8'hff) begin
        since <= since + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_flush <= 8'hff;
      end else if (flush[car]) begin
        since_flush <= '0;
      end else if (since_flush != 8'hff) begin
        since_flush <= since_flush + 1'b1;
      end
    end

    env_flush_gap :
    assume property (@(posedge clk) !flush[car] || 32'(since_flush) + 1 >= FLUSH_GAP);

    env_item_gap :
    assume property (@(posedge clk) !(in_valid && 32'(in_hdr.ch) == car) || 32'(since) + 1 >= ITEM_GAP);
  end

  // CONTROL
  // A set changes only at the end of a cycle in which its carrier was not collecting, and
  // every set is one that admission lets through on the fields that the sequencer reads.
  ra_cfg_t active_cfg[NUM_CAR];

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_ctrl
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active_cfg[car] <= '0;
      end else if (cfg_load[car] && !cfg.collecting[car]) begin
        active_cfg[car] <= cfg_next[car];
      end
    end

    assign cfg.cfg[car]    = active_cfg[car];
    assign cfg.retune[car] = retune[car];
    assign cfg.flush[car]  = flush[car];
    assign seq_ctl.flush[car] = flush[car];

    env_cfg_legal :
    assume property (@(posedge clk)
        32'(cfg_next[car].num_slots) >= NS_MIN && 32'(cfg_next[car].num_slots) <= NS_LIMIT &&
        cfg_next[car].i_max != '0 && 32'(cfg_next[car].i_max) <= IMAX_LIMIT);
  end

  // A task that cuts the collector's hand-over free keeps its sets within the same limits.
  for (genvar car = 0; car < NUM_CAR; car++) begin : g_handed
    if (HANDED_CUT) begin : g_cut
      env_handed_legal :
      assume property (@(posedge clk) !frame.done[car] ||
          (32'(frame.done_cfg[car].num_slots) >= NS_MIN &&
           32'(frame.done_cfg[car].num_slots) <= NS_LIMIT && frame.done_cfg[car].i_max != '0 &&
           32'(frame.done_cfg[car].i_max) <= IMAX_LIMIT));
    end
  end

  // DETECTOR STAND-IN
  // Every stand-in takes a request within READY_MAX cycles and answers within its budget with
  // any outcome the solver picks.
  localparam int unsigned WAIT_W = 8;

  logic              det_busy;
  logic [WAIT_W-1:0] det_age;
  logic [WAIT_W-1:0] det_wait;
  logic              det_done;

  assign visit.ready = !det_busy && (det_ready || 32'(det_wait) >= READY_MAX);
  assign det_done    = det_busy && (det_finish || 32'(det_age) >= DET_CYCLES);
  assign visit.done  = det_done;
  assign visit.count = det_count;
  assign visit.cand  = det_cand;

  env_det_count :
  assume property (@(posedge clk) det_count != 2'd3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_busy <= 1'b0;
      det_age  <= '0;
      det_wait <= '0;
    end else begin
      if (visit.valid && visit.ready) begin
        det_busy <= 1'b1;
        det_age  <= WAIT_W'(1);
      end else if (det_done) begin
        det_busy <= 1'b0;
      end else if (det_busy) begin
        det_age <= det_age + 1'b1;
      end
      det_wait <= (visit.valid && !visit.ready) ? det_wait + 1'b1 : '0;
    end
  end

  // DEMODULATOR, DECODER AND ACCEPTOR STAND-IN
  // The acceptor judges a candidate only after the demodulator has taken it, and within the
  // demodulator, decoder and acceptor budgets of that moment.
  logic              dem_busy;
  logic [WAIT_W-1:0] dem_age;
  logic [WAIT_W-1:0] dem_wait;
  logic              dem_done;
  logic              acc_open;  // started, not yet judged
  logic              acc_timed;  // the demodulator has taken the candidate
  logic [WAIT_W-1:0] acc_age;
  logic              acc_result;
  logic [SLOT_W-1:0] acc_slot;
  logic [  NS_W-1:0] acc_slots;

  assign dem_cmd.ready = !dem_busy && (dem_ready || 32'(dem_wait) >= READY_MAX);
  assign dem_done      = dem_busy && (dem_finish || 32'(dem_age) >= DEM_CYCLES);
  assign dem_cmd.done  = dem_done;

  assign acc_result = acc_open && acc_timed &&
      (acc_finish || 32'(acc_age) >= DEM_CYCLES + DEC_CYCLES + ACC_CYCLES);
  assign acc_ctx.result = acc_result;
  assign acc_ctx.outcome = acc_outcome;
  assign acc_ctx.twin_valid = acc_twin_valid;
  assign acc_ctx.twin_slot = acc_twin_slot;

  // A twin is reported only for an accepted burst with two replicas, inside the frame.
  env_acc_twin :
  assume property (@(posedge clk) !acc_twin_valid || (acc_outcome == ACC_OK &&
      NS_W'(acc_twin_slot) < acc_slots && acc_twin_slot != acc_slot));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dem_busy  <= 1'b0;
      dem_age   <= '0;
      dem_wait  <= '0;
      acc_open  <= 1'b0;
      acc_timed <= 1'b0;
      acc_age   <= '0;
    end else begin
      if (dem_cmd.valid && dem_cmd.ready) begin
        dem_busy <= 1'b1;
        dem_age  <= WAIT_W'(1);
      end else if (dem_done) begin
        dem_busy <= 1'b0;
      end else if (dem_busy) begin
        dem_age <= dem_age + 1'b1;
      end
      dem_wait <= (dem_cmd.valid && !dem_cmd.ready) ? dem_wait + 1'b1 : '0;

      if (acc_ctx.start) begin
        acc_open  <= 1'b1;
        acc_timed <= 1'b0;
      end else if (acc_result) begin
        acc_open  <= 1'b0;
        acc_timed <= 1'b0;
      end else if (dem_cmd.valid && dem_cmd.ready) begin
        acc_timed <= 1'b1;
        acc_age   <= WAIT_W'(1);
      end else if (acc_timed) begin
        acc_age <= acc_age + 1'b1;
      end
    end
    if (acc_ctx.start) begin
      acc_slot  <= acc_ctx.slot;
      acc_slots <= acc_ctx.cfg.num_slots;
    end
  end

  assign can_cmd.bits = '0;

  // CANCELLER STAND-IN
  logic              can_busy;
  logic [WAIT_W-1:0] can_age;
  logic [WAIT_W-1:0] can_wait;
  logic              can_done;

  assign can_cmd.ready           = !can_busy && (can_ready || 32'(can_wait) >= READY_MAX);
  assign can_done                = can_busy && (can_finish || 32'(can_age) >= CAN_CYCLES);
  assign can_cmd.done            = can_done;
  assign can_cmd.touch_prev      = can_touch[0];
  assign can_cmd.touch_next      = can_touch[1];
  assign can_cmd.twin_touch_prev = can_touch[2];
  assign can_cmd.twin_touch_next = can_touch[3];
  assign can_cmd.refined         = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      can_busy <= 1'b0;
      can_age  <= '0;
      can_wait <= '0;
    end else begin
      if (can_cmd.valid && can_cmd.ready) begin
        can_busy <= 1'b1;
        can_age  <= WAIT_W'(1);
      end else if (can_done) begin
        can_busy <= 1'b0;
      end else if (can_busy) begin
        can_age <= can_age + 1'b1;
      end
      can_wait <= (can_cmd.valid && !can_cmd.ready) ? can_wait + 1'b1 : '0;
    end
  end

  // PROOF HELPERS
  // Invariants of the sequencer that k-induction needs for own_steps. They are proved in the
  // same task and name internal signals of the sequencer and of its bound checker. The task
  // cuts the collector's outputs free and assumes frame_once and handed_legal in its place,
  // which pdr proves with the collector in.
  for (genvar c = 0; c < NUM_CAR; c++) begin : g_helper
    ra_cfg_t snapshot;
    ra_cfg_t copy[2];  // the checker's snapshot of each bank
    ra_cfg_t kept[2];  // the sequencer's
    logic [1:0] held;
    logic active;
    logic own_open;  // the carrier's turn, after its load cycle
    logic [IMAX_W-1:0] pass;
    logic [SLOT_W-1:0] next_slot;
    logic [NS_MAX-1:0] dirty;
    logic [NS_MAX-1:0] outside;
    logic [7:0] own_turns;
    logic [1:0] token;
    logic [31:0] turns_allowed;

    // Array elements are copied into plain signals, which the proof front end needs.
    assign held = u_seq.held[c];
    assign active = u_seq.active[c];
    assign pass = u_seq.pass[c];
    assign next_slot = u_seq.next_slot[c];
    assign dirty = u_seq.dirty[c];
    assign own_turns = u_seq.u_sic_chk.own_turns[c];
    assign token = u_seq.u_sic_chk.token[c];
    assign snapshot = u_seq.snap[c][u_seq.act_bank[c]];
    assign own_open  = !u_seq.u_sic_chk.engine_idle && !u_seq.u_sic_chk.turn_start &&
        u_seq.e_idx == c;

    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      assign copy[bank] = u_seq.u_sic_chk.bank_cfg[c][bank];
      assign kept[bank] = u_seq.snap[c][bank];
    end

    always_comb begin
      for (int slot = 0; slot < NS_MAX; slot++) begin
        outside[slot] = NS_W'(slot) >= snapshot.num_slots;
      end
    end

    assign turns_allowed = (32'(pass) - 1) * 32'(snapshot.num_slots) + 32'(next_slot) +
        32'(own_open);

    helper_turns :
    assert property (@(posedge clk) disable iff (!rst_n) !active || 32'(own_turns) <= turns_allowed);

    helper_pass :
    assert property (@(posedge clk) disable iff (!rst_n)
        !active || (pass != '0 && pass <= snapshot.i_max &&
        NS_W'(next_slot) < snapshot.num_slots && (dirty & outside) == '0));

    helper_context :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(active && own_open) || (u_seq.e_pass == pass && u_seq.e_slot == next_slot &&
        u_seq.e_cfg == snapshot && u_seq.e_bank == u_seq.act_bank[c]));

    helper_snapshot :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!held[0] || copy[0] == kept[0]) && (!held[1] || copy[1] == kept[1]));

    helper_legal :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!held[0] || (32'(kept[0].num_slots) inside {[NS_MIN : NS_MAX]} && kept[0].i_max != '0)) &&
        (!held[1] || (32'(kept[1].num_slots) inside {[NS_MIN : NS_MAX]} && kept[1].i_max != '0)));

    // The sequencer gives a bank up one cycle before it returns it.
    logic [1:0] returning;
    logic [1:0] expect_held;

    assign returning = (u_seq.report && u_seq.report_idx == c) ? (2'b01 << u_seq.report_bank) : '0;
    assign expect_held = !active ? 2'b00 : u_seq.waiting[c] ? 2'b11 : (2'b01 << u_seq.act_bank[c]);

    helper_token :
    assert property (@(posedge clk) disable iff (!rst_n) token == (held | returning));

    helper_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        held == expect_held && (active || !u_seq.waiting[c]));

    helper_active :
    assert property (@(posedge clk) disable iff (!rst_n) !active || held[u_seq.act_bank[c]]);
  end

  helper_served :
  assert property (@(posedge clk) disable iff (!rst_n) u_seq.u_sic_chk.engine_idle ||
      (u_seq.active[u_seq.e_idx] &&
       (u_seq.u_sic_chk.turn_start || u_seq.e_bank == u_seq.act_bank[u_seq.e_idx])));

  // BOUND HELPERS
  // Invariants that k-induction needs for sic_bound, at two carriers. A frame has spent no more
  // cycles in SIC than the turns completed since its entry at the step budget each, plus the
  // running turn, and it has seen at most one turn of the other carrier before each own turn.
  localparam int unsigned STEP = FORMAL_STEP_CYCLES;

  logic        turn_open;
  logic [31:0] turn_now;  // cycles of the running turn, this one included

  assign turn_open = !u_seq.u_sic_chk.engine_idle;
  assign turn_now = !turn_open ? 32'd1 : u_seq.u_sic_chk.turn_start ? 32'd2 :
      32'(u_seq.u_sic_chk.own_cycles) + 32'(u_seq.u_sic_chk.unit_cycles) + 32'd1;

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_bound
    logic [15:0] done_turns;
    logic [15:0] age;
    logic        own_load;
    logic        in_own;
    logic        other_last;  // the running or the last turn was the other carrier's
    logic [31:0] own_now;  // own turns since entry, the one loading included
    logic [31:0] overlap;

    assign age        = u_seq.u_sic_chk.age[c];
    assign own_load   = u_seq.u_sic_chk.turn_start && u_seq.e_idx == c;
    assign in_own     = turn_open && u_seq.e_idx == c;
    assign other_last = turn_open ? !in_own : (u_seq.rr_last != c);
    assign own_now    = 32'(g_helper[c].own_turns) + 32'(own_load);
    assign overlap    = 32'(done_turns) + 32'(turn_open);

    always_ff @(posedge clk) begin
      if (!rst_n || u_seq.act_start[c]) begin
        done_turns <= '0;
      end else if (u_seq.active[c] && u_seq.u_sic_chk.turn_last && done_turns != '1) begin
        done_turns <= done_turns + 1'b1;
      end
    end

    bound_helper_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_seq.active[c] || 32'(age) + 1 <= 32'(done_turns) * STEP + turn_now);

    bound_helper_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!g_helper[c].held[0] || (32'(g_helper[c].kept[0].num_slots) <= NS_LIMIT &&
                                  32'(g_helper[c].kept[0].i_max) <= IMAX_LIMIT)) &&
        (!g_helper[c].held[1] || (32'(g_helper[c].kept[1].num_slots) <= NS_LIMIT &&
                                  32'(g_helper[c].kept[1].i_max) <= IMAX_LIMIT)));

    bound_helper_turns :
    assert property (@(posedge clk) disable iff (!rst_n)
        !u_seq.active[c] || overlap <= 2 * own_now + 32'(other_last));
  end

endmodule

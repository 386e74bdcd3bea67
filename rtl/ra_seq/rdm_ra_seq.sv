// SIC sequencer: holds the handed-over frames and runs their slot visits in round-robin turns.
module rdm_ra_seq #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic                 clk,
    input logic                 rst_n,
          rdm_ra_frame_if.seq   frame,
          rdm_ra_fs_sel_if.seq  sel,
          rdm_ra_visit_if.seq   visit,
          rdm_ra_dem_if.seq     dem,
          rdm_ra_acc_if.seq     acc,
          rdm_ra_can_if.seq     can,
          rdm_ra_seq_ctl_if.seq ctl
);

  import rdm_ra_pkg::*;

  localparam int unsigned CAR_IDX_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1;
  localparam int unsigned SLOTS = NS_MAX;
  localparam int unsigned COUNT_W = 8;
  localparam logic [COUNT_W-1:0] COUNT_TOP = '1;
  localparam int unsigned LEN_W = FS_ADDR_W + 1;
  localparam int unsigned IF_CAR = frame.NUM_CAR;

  // Owners of the SIC port
  localparam logic [1:0] USER_DET = 2'd0;
  localparam logic [1:0] USER_DEM = 2'd1;
  localparam logic [1:0] USER_CAN = 2'd2;

  typedef enum logic [3:0] {
    E_PICK,
    E_LOAD,
    E_TURN,
    E_DET,
    E_DET_WAIT,
    E_ACC_START,
    E_DEM,
    E_DEM_WAIT,
    E_CAN,
    E_CAN_WAIT,
    E_NEXT,
    E_STEP_END,
    E_END
  } engine_e;

  typedef struct packed {
    logic [COUNT_W-1:0] candidates;
    logic [COUNT_W-1:0] decodes;
    logic [COUNT_W-1:0] errors;
    logic [COUNT_W-1:0] duplicates;
  } counts_t;

  function automatic logic [COUNT_W-1:0] add_sat(logic [COUNT_W-1:0] count, logic [1:0] step);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(step);
    return sum[COUNT_W] ? COUNT_TOP : sum[COUNT_W-1:0];
  endfunction

  function automatic logic [SLOTS-1:0] frame_mask(logic [NS_W-1:0] num_slots);
    logic [SLOTS-1:0] mask;
    for (int i = 0; i < SLOTS; i++) begin
      mask[i] = NS_W'(i) < num_slots;
    end
    return mask;
  endfunction

  function automatic logic [SLOT_W-1:0] lowest(logic [SLOTS-1:0] set);
    logic [SLOT_W-1:0] slot;
    slot = '0;
    for (int i = SLOTS - 1; i >= 0; i--) begin
      if (set[i]) begin
        slot = SLOT_W'(i);
      end
    end
    return slot;
  endfunction

  engine_e state;

  // ENGINE CONTEXT
  logic [CAR_IDX_W-1:0] e_idx;
  logic e_bank;
  logic [SLOT_W-1:0] e_slot;
  logic [IMAX_W-1:0] e_pass;
  logic [FRAME_NUM_W-1:0] e_number;
  ra_cfg_t e_cfg;
  logic e_fresh;  // no visit yet in this frame
  logic [LEN_W-1:0] e_length;
  logic [1:0] e_user;
  logic [1:0] e_count;
  cand_t e_cand[CAND_MAX];
  logic e_index;  // candidate of the visit
  cand_t cur_cand;
  logic dem_done;
  logic acc_done;
  acc_outcome_e e_outcome;
  logic e_twin_valid;
  logic [SLOT_W-1:0] e_twin;

  // PER-CARRIER STATE
  logic [1:0] held[NUM_CAR];  // banks the sequencer owns
  logic [1:0] marked[NUM_CAR];  // banks whose frames are flushed
  logic [NUM_CAR-1:0] active;  // a frame is in SIC
  logic [NUM_CAR-1:0] act_bank;
  logic [NUM_CAR-1:0] waiting;  // the other bank holds a frame that waits
  logic [NUM_CAR-1:0] fresh;
  logic [FRAME_NUM_W-1:0] number[NUM_CAR][2];
  ra_cfg_t snap[NUM_CAR][2];
  logic [SLOTS-1:0] dirty[NUM_CAR];
  logic [IMAX_W-1:0] pass[NUM_CAR];
  logic [SLOT_W-1:0] next_slot[NUM_CAR];
  counts_t counts[NUM_CAR];
  logic [NUM_CAR-1:0] act_start;  // a frame enters SIC

  // ROUND ROBIN
  logic [CAR_IDX_W-1:0] rr_last;
  logic [CAR_IDX_W-1:0] pick;
  logic pick_valid;

  // The nearest active carrier after the last one served, rr_last itself coming last
  always_comb begin
    logic [CAR_IDX_W:0] best;
    logic [CAR_IDX_W:0] distance;
    pick_valid = 1'b0;
    pick       = rr_last;
    best       = (CAR_IDX_W + 1)'(NUM_CAR);
    for (int c = 0; c < NUM_CAR; c++) begin
      if (CAR_IDX_W'(c) > rr_last) begin
        distance = (CAR_IDX_W + 1)'(c) - (CAR_IDX_W + 1)'(rr_last) - 1'b1;
      end else begin
        distance = (CAR_IDX_W + 1)'(c + NUM_CAR) - (CAR_IDX_W + 1)'(rr_last) - 1'b1;
      end
      if (active[c] && distance < best) begin
        best       = distance;
        pick       = CAR_IDX_W'(c);
        pick_valid = 1'b1;
      end
    end
  end

  // SERVED CARRIER
  // Read with constant indices only, so that a one-carrier build never indexes past its arrays.
  logic s_bank;
  logic [SLOT_W-1:0] s_next;
  logic [IMAX_W-1:0] s_pass;
  logic [FRAME_NUM_W-1:0] s_number;
  ra_cfg_t s_cfg;
  logic s_fresh;
  logic [1:0] s_marked;
  logic [SLOTS-1:0] s_dirty;
  counts_t s_counts;

  always_comb begin
    s_bank   = 1'b0;
    s_next   = '0;
    s_pass   = '0;
    s_number = '0;
    s_cfg    = '0;
    s_fresh  = 1'b0;
    s_marked = '0;
    s_dirty  = '0;
    s_counts = '0;
    for (int c = 0; c < NUM_CAR; c++) begin
      if (e_idx == CAR_IDX_W'(c)) begin
        s_bank   = act_bank[c];
        s_next   = next_slot[c];
        s_pass   = pass[c];
        s_number = number[c][act_bank[c]];
        s_cfg    = snap[c][act_bank[c]];
        s_fresh  = fresh[c];
        s_marked = marked[c];
        s_dirty  = dirty[c];
        s_counts = counts[c];
      end
    end
  end

  // TURN DECISIONS
  logic e_marked;
  logic turn_end;  // the turn ends a flushed frame without a step
  logic visit_start;
  logic [SLOTS-1:0] e_dirty;
  logic [SLOTS-1:0] above;
  logic [SLOTS-1:0] cancel_set;
  logic cancel_done;
  logic step_continue;
  logic new_pass;
  frame_status_e end_status;

  assign e_marked    = s_marked[e_bank];
  assign turn_end    = state == E_TURN && e_marked;
  assign visit_start = state == E_TURN && !e_marked;
  assign e_dirty     = s_dirty;
  assign above       = e_dirty & ({SLOTS{1'b1}} << (5'(e_slot) + 5'd1));
  assign cancel_done = state == E_CAN_WAIT && can.done;

  // Slots a cancellation touches, clipped to the frame
  always_comb begin
    logic [SLOTS-1:0] own;
    logic [SLOTS-1:0] twin;
    own        = SLOTS'(1) << e_slot;
    twin       = SLOTS'(1) << e_twin;
    cancel_set = own;
    if (can.touch_prev) cancel_set |= own >> 1;
    if (can.touch_next) cancel_set |= own << 1;
    if (e_twin_valid) begin
      cancel_set |= twin;
      if (can.twin_touch_prev) cancel_set |= twin >> 1;
      if (can.twin_touch_next) cancel_set |= twin << 1;
    end
    cancel_set &= frame_mask(e_cfg.num_slots);
  end

  always_comb begin
    step_continue = 1'b0;
    new_pass      = 1'b0;
    end_status    = FST_DONE;
    if (e_marked) begin
      end_status = FST_FLUSHED;
    end else if (above != '0) begin
      step_continue = 1'b1;
    end else if (e_dirty == '0) begin
      end_status = FST_DONE;
    end else if (e_pass < e_cfg.i_max) begin
      step_continue = 1'b1;
      new_pass      = 1'b1;
    end else begin
      end_status = FST_CAPPED;
    end
  end

  // ENGINE
  logic last_cand;

  assign last_cand = e_index == 1'b1 || e_count == 2'd1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state   <= E_PICK;
      rr_last <= CAR_IDX_W'(NUM_CAR - 1);
    end else begin
      unique case (state)
        E_PICK: begin
          if (pick_valid) begin
            state <= E_LOAD;
          end
        end
        E_LOAD: begin
          state <= E_TURN;
        end
        E_TURN: begin
          state <= e_marked ? E_END : E_DET;
        end
        E_DET: begin
          if (visit.ready) begin
            state <= E_DET_WAIT;
          end
        end
        E_DET_WAIT: begin
          if (visit.done) begin
            state <= (visit.count == 2'd0) ? E_STEP_END : E_ACC_START;
          end
        end
        E_ACC_START: begin
          state <= E_DEM;
        end
        E_DEM: begin
          if (dem.ready) begin
            state <= E_DEM_WAIT;
          end
        end
        E_DEM_WAIT: begin
          if (dem_done && acc_done) begin
            state <= (e_outcome == ACC_OK) ? E_CAN : E_NEXT;
          end
        end
        E_CAN: begin
          if (can.ready) begin
            state <= E_CAN_WAIT;
          end
        end
        E_CAN_WAIT: begin
          if (can.done) begin
            state <= E_NEXT;
          end
        end
        E_NEXT: begin
          state <= last_cand ? E_STEP_END : E_ACC_START;
        end
        E_STEP_END: begin
          rr_last <= e_idx;
          state   <= step_continue ? E_PICK : E_END;
        end
        E_END: begin
          rr_last <= e_idx;
          state   <= E_PICK;
        end
        default: begin
          state <= E_PICK;
        end
      endcase
    end
  end

  // Turn context, loaded from the picked carrier
  // The select port's fields are reset so that the frame store sees known values before the
  // first turn.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_idx    <= '0;
      e_bank   <= 1'b0;
      e_length <= '0;
      e_user   <= USER_DET;
    end else begin
      if (state == E_PICK) begin
        e_idx <= pick;
      end
      if (state == E_LOAD) begin
        e_bank <= s_bank;
      end
      if (state == E_TURN) begin
        e_length <= {(LEN_W - 2)'(e_cfg.num_slots) * (LEN_W - 2)'(e_cfg.slot_len), 2'b00};
        e_user   <= USER_DET;
      end
      if (state == E_ACC_START) begin
        e_user <= USER_DEM;
      end
      if (state == E_DEM_WAIT && dem_done && acc_done && e_outcome == ACC_OK) begin
        e_user <= USER_CAN;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == E_LOAD) begin
      e_slot   <= s_next;
      e_pass   <= s_pass;
      e_number <= s_number;
      e_cfg    <= s_cfg;
      e_fresh  <= s_fresh;
    end
    if (state == E_DET_WAIT && visit.done) begin
      e_count <= visit.count;
      e_cand  <= visit.cand;
      e_index <= 1'b0;
    end
    if (state == E_NEXT) begin
      e_index <= 1'b1;
    end
  end

  assign cur_cand = e_cand[e_index];

  // Decoder and acceptor completions may come in either order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dem_done     <= 1'b0;
      acc_done     <= 1'b0;
      e_twin_valid <= 1'b0;
    end else if (state == E_ACC_START) begin
      dem_done <= 1'b0;
      acc_done <= 1'b0;
    end else begin
      if (dem.done) begin
        dem_done <= 1'b1;
      end
      if (acc.result) begin
        acc_done     <= 1'b1;
        e_outcome    <= acc.outcome;
        e_twin_valid <= acc.twin_valid;
        e_twin       <= acc.twin_slot;
      end
    end
  end

  // PER-CARRIER UPDATE
  for (genvar c = 0; c < NUM_CAR; c++) begin : g_car
    logic here;
    logic take;
    logic leave;
    logic enter_waiting;
    logic [1:0] take_mask;
    logic [1:0] leave_mask;
    logic [1:0] held_next;
    logic result_here;

    assign here          = e_idx == CAR_IDX_W'(c);
    assign take          = frame.done[c];
    assign leave         = state == E_END && here;
    assign take_mask     = take ? (2'b01 << frame.done_bank[c]) : 2'b00;
    assign leave_mask    = leave ? (2'b01 << e_bank) : 2'b00;
    assign held_next     = (held[c] & ~leave_mask) | take_mask;
    assign enter_waiting = leave && waiting[c];
    assign act_start[c]  = enter_waiting || (take && (leave ? !waiting[c] : !active[c]));
    assign result_here   = here && acc.result;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        held[c]     <= '0;
        marked[c]   <= '0;
        active[c]   <= 1'b0;
        waiting[c]  <= 1'b0;
        act_bank[c] <= 1'b0;
      end else begin
        held[c] <= held_next;
        if (ctl.flush[c]) begin
          marked[c] <= held_next;
        end else begin
          marked[c] <= marked[c] & ~leave_mask & ~take_mask;
        end

        if (enter_waiting) begin
          act_bank[c] <= !act_bank[c];
          waiting[c]  <= 1'b0;
        end else if (act_start[c]) begin
          active[c]   <= 1'b1;
          act_bank[c] <= frame.done_bank[c];
        end else if (leave) begin
          active[c] <= 1'b0;
        end else if (take) begin
          waiting[c] <= 1'b1;
        end
      end
    end

    // Hand-over data, kept by bank
    always_ff @(posedge clk) begin
      if (take) begin
        number[c][frame.done_bank[c]] <= frame.done_number[c];
        snap[c][frame.done_bank[c]]   <= frame.done_cfg[c];
      end
    end

    // Frame state
    always_ff @(posedge clk) begin
      if (act_start[c]) begin
        dirty[c] <= frame_mask(
            enter_waiting ? snap[c][!act_bank[c]].num_slots : frame.done_cfg[c].num_slots
        );
        pass[c] <= IMAX_W'(1);
        next_slot[c] <= '0;
        fresh[c] <= 1'b1;
        counts[c] <= '0;
      end else if (here) begin
        if (visit_start) begin
          dirty[c][e_slot] <= 1'b0;
          fresh[c]         <= 1'b0;
        end
        if (cancel_done) begin
          dirty[c] <= dirty[c] | cancel_set;
        end
        if (state == E_STEP_END && step_continue) begin
          next_slot[c] <= new_pass ? lowest(e_dirty) : lowest(above);
          if (new_pass) begin
            pass[c] <= pass[c] + 1'b1;
          end
        end
        if (state == E_DET_WAIT && visit.done) begin
          counts[c].candidates <= add_sat(counts[c].candidates, visit.count);
        end
        if (result_here) begin
          unique case (acc.outcome)
            ACC_OK:  counts[c].decodes <= add_sat(counts[c].decodes, 2'd1);
            ACC_DUP: counts[c].duplicates <= add_sat(counts[c].duplicates, 2'd1);
            default: counts[c].errors <= add_sat(counts[c].errors, 2'd1);
          endcase
        end
      end
    end
  end

  // SIC PORT SELECT
  assign sel.car    = CAR_W'(e_idx);
  assign sel.bank   = e_bank;
  assign sel.length = e_length;
  assign sel.user   = e_user;

  // REQUESTS
  assign visit.valid = state == E_DET;
  assign visit.car   = CAR_W'(e_idx);
  assign visit.slot  = e_slot;
  assign visit.cfg   = e_cfg;

  assign acc.start       = state == E_ACC_START;
  assign acc.frame_start = visit_start && e_fresh;
  assign acc.car         = CAR_W'(e_idx);
  assign acc.number      = e_number;
  assign acc.slot        = e_slot;
  assign acc.pass        = e_pass;
  assign acc.cand        = cur_cand;
  assign acc.cfg         = e_cfg;

  assign dem.valid = state == E_DEM;
  assign dem.car   = CAR_W'(e_idx);
  assign dem.cand  = cur_cand;
  assign dem.cfg   = e_cfg;

  assign can.valid      = state == E_CAN;
  assign can.slot       = e_slot;
  assign can.twin_valid = e_twin_valid;
  assign can.twin_slot  = e_twin;
  assign can.cand       = cur_cand;
  assign can.cfg        = e_cfg;

  // FRAME REPORT AND BANK RETURN
  logic report;
  logic [CAR_IDX_W-1:0] report_idx;
  logic report_bank;
  frame_status_e report_status;
  logic [IMAX_W-1:0] report_passes;
  counts_t report_counts;
  logic [FRAME_NUM_W-1:0] report_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report <= 1'b0;
    end else begin
      report <= state == E_END;
    end
    if (state == E_END) begin
      report_idx    <= e_idx;
      report_bank   <= e_bank;
      report_number <= e_number;
      report_passes <= s_fresh ? '0 : s_pass;
      report_counts <= s_counts;
    end
    if (turn_end) begin
      report_status <= FST_FLUSHED;
    end else if (state == E_STEP_END) begin
      report_status <= end_status;
    end
  end

  // Every lane of the interfaces is driven, also past NUM_CAR when they are built wider.
  for (genvar c = 0; c < IF_CAR; c++) begin : g_release
    if (c < NUM_CAR) begin : g_car
      assign frame.release_bank[c]  = report && report_idx == CAR_IDX_W'(c);
      assign frame.release_which[c] = report_bank;
      assign ctl.busy[c]            = active[c] || frame.release_bank[c];
    end else begin : g_none
      assign frame.release_bank[c]  = 1'b0;
      assign frame.release_which[c] = 1'b0;
      assign ctl.busy[c]            = 1'b0;
    end
  end

  assign ctl.frame_valid      = report;
  assign ctl.frame_car        = CAR_W'(report_idx);
  assign ctl.frame_number     = report_number;
  assign ctl.frame_status     = report_status;
  assign ctl.frame_passes     = report_passes;
  assign ctl.frame_candidates = report_counts.candidates;
  assign ctl.frame_decodes    = report_counts.decodes;
  assign ctl.frame_errors     = report_counts.errors;
  assign ctl.frame_duplicates = report_counts.duplicates;

endmodule

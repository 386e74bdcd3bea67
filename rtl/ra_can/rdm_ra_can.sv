// Canceller: re-estimates an accepted burst over its whole length and subtracts it and its twin.
module rdm_ra_can
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic             [CAR_W-1:0] car,    // carrier of the frame in SIC
          rdm_ra_can_if.can             cmd,
          rdm_ra_fs_if.user             fs,
          rdm_ra_evt_if.can             evt
);

  typedef enum logic [3:0] {
    CAN_IDLE,
    CAN_SYMBOLS,
    CAN_REQUEST,
    CAN_PASS,
    CAN_SETTLE,
    CAN_UPDATE,
    CAN_GAINS,
    CAN_REGEN,
    CAN_DONE
  } can_state_e;

  can_state_e state;
  pass_e      pass;
  logic       twin_copy;  // the copy in work is the twin
  logic       iteration;

  // COMMAND
  logic [       SLOT_W-1:0] slot;
  logic                     twin_valid;
  logic [       SLOT_W-1:0] twin_slot;
  logic [     METRIC_W-1:0] metric;
  logic [             63:0] sync;
  logic [RA_SYNC_LEN_W-1:0] sync_len;
  logic [              4:0] rows;
  logic [              4:0] cols;
  logic [        SEG_W-1:0] seg;
  logic [         LS_W-1:0] slot_len;
  logic [         NS_W-1:0] num_slots;
  logic [         RC_W-1:0] payload_len;
  logic [    SYM_CNT_W-1:0] burst_len;
  logic [      FS_ADDR_W:0] frame_len;  // samples
  logic [        POS_W-1:0] tau_limit;  // last position in the frame

  // ESTIMATES
  logic        [ POS_W-1:0] tau;  // own copy
  logic signed [FREQ_W-1:0] freq;
  logic        [ POS_W-1:0] copy_tau;

  // UNITS
  logic                          sym_start;
  logic                          sym_done;
  logic        [  SYM_IDX_W-1:0] est_index;
  logic        [PHASE_IDX_W-1:0] est_phase;
  logic        [  SYM_IDX_W-1:0] track_index;
  logic        [PHASE_IDX_W-1:0] track_phase;
  logic                          fe_req_valid;
  logic                          fe_req_ready;
  logic        [      POS_W-1:0] fe_req_pos;
  logic                          fe_rd_en;
  logic signed [ FS_SADDR_W-1:0] fe_rd_addr;
  logic                          fe_out_valid;
  logic        [  SYM_CNT_W-1:0] fe_out_index;
  logic signed [       FE_W-1:0] fe_out_i;
  logic signed [       FE_W-1:0] fe_out_q;
  logic                          fe_done;
  logic                          pass_start;
  logic        [            2:0] seg_shift;
  logic                          update_start;
  logic                          gains_start;
  logic                          est_busy;
  logic                          update_done;
  logic                          gains_done;
  logic signed [       DT_W-1:0] time_step;
  logic signed [     FREQ_W-1:0] freq_step;
  logic signed [     GAIN_W-1:0] gain_re       [SEG_COUNT];
  logic signed [     GAIN_W-1:0] gain_im       [SEG_COUNT];
  logic        [  SEG_IDX_W-1:0] gain_last;
  logic        [         RC_W:0] last_len;
  logic        [    RECIP_W-1:0] pair_recip;
  logic                          copy_start;
  logic                          c_valid;
  logic                          c_ready;
  logic signed [     GAIN_W-1:0] c_re;
  logic signed [     GAIN_W-1:0] c_im;
  logic                          regen_done;
  logic        [  FS_ADDR_W-1:0] span_lo;
  logic        [  FS_ADDR_W-1:0] span_hi;
  logic                          regen_rd_en;
  logic        [  FS_ADDR_W-1:0] regen_rd_addr;
  logic                          sat_event;

  // SEGMENTS OF A PASS
  logic [      2:0] log_payload;
  logic [LAG_W-1:0] slope_lag;

  always_comb begin
    log_payload = 3'd0;
    for (int b = 0; b < RC_W; b++) if (payload_len[b]) log_payload = 3'(b);
  end

  // D = 2^(bitlen(J) - 2) with J = N >> 3, so log2 D = floor(log2 N) - 4 in iteration 1
  always_comb begin
    slope_lag = '0;
    if (iteration && log_payload > 3'd4) slope_lag = LAG_W'(log_payload - 3'd4);
  end

  assign seg_shift = pass == PASS_GAIN ? seg : 3'(EST_SEG_LOG);

  // FRONT END REQUEST
  always_comb begin
    fe_req_pos = copy_tau + POS_W'({sync_len, 6'd0});
    if (pass == PASS_EARLY) fe_req_pos = fe_req_pos - POS_W'(EARLY_LATE);
    if (pass == PASS_LATE) fe_req_pos = fe_req_pos + POS_W'(EARLY_LATE);
  end

  assign fe_req_valid = state == CAN_REQUEST;
  assign pass_start   = fe_req_valid && fe_req_ready;
  assign est_index    = SYM_IDX_W'(sync_len) + SYM_IDX_W'(fe_out_index);

  // CONTROL
  logic signed [TAU_W-1:0] tau_next;
  logic signed [TAU_W-1:0] twin_next;
  logic signed [ FREQ_W:0] freq_next;
  logic signed [TAU_W-1:0] slot_distance;

  assign tau_next      = TAU_W'(tau) + TAU_W'(time_step);
  assign freq_next     = (FREQ_W + 1)'(freq) + (FREQ_W + 1)'(freq_step);
  assign slot_distance = (TAU_W'(twin_slot) - TAU_W'(slot)) * TAU_W'({slot_len, 6'd0});
  assign twin_next     = TAU_W'(tau) + slot_distance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state            <= CAN_IDLE;
      sym_start        <= 1'b0;
      update_start     <= 1'b0;
      gains_start      <= 1'b0;
      copy_start       <= 1'b0;
      cmd.done         <= 1'b0;
      evt.cancel_valid <= 1'b0;
    end else begin
      sym_start        <= 1'b0;
      update_start     <= 1'b0;
      gains_start      <= 1'b0;
      copy_start       <= 1'b0;
      cmd.done         <= 1'b0;
      evt.cancel_valid <= 1'b0;
      case (state)
        CAN_IDLE: begin
          if (cmd.valid) begin
            sym_start <= 1'b1;
            state     <= CAN_SYMBOLS;
          end
        end
        CAN_SYMBOLS: if (sym_done) state <= CAN_REQUEST;
        CAN_REQUEST: if (fe_req_ready) state <= CAN_PASS;
        CAN_PASS:    if (fe_done) state <= CAN_SETTLE;
        CAN_SETTLE: begin
          if (!est_busy) begin
            case (pass)
              PASS_PROMPT, PASS_EARLY: state <= CAN_REQUEST;
              PASS_LATE: begin
                update_start <= 1'b1;
                state        <= CAN_UPDATE;
              end
              default: begin
                gains_start <= 1'b1;
                state       <= CAN_GAINS;
              end
            endcase
          end
        end
        CAN_UPDATE:  if (update_done) state <= CAN_REQUEST;
        CAN_GAINS: begin
          if (gains_done) begin
            copy_start <= 1'b1;
            state      <= CAN_REGEN;
          end
        end
        CAN_REGEN: begin
          if (regen_done) begin
            evt.cancel_valid <= 1'b1;
            if (!twin_copy && twin_valid) state <= CAN_REQUEST;
            else state <= CAN_DONE;
          end
        end
        default: begin
          cmd.done <= 1'b1;
          state    <= CAN_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      CAN_IDLE: begin
        if (cmd.valid) begin
          slot <= cmd.slot;
          twin_valid <= cmd.twin_valid;
          twin_slot <= cmd.twin_slot;
          metric <= cmd.cand.metric;
          tau <= cmd.cand.pos;
          copy_tau <= cmd.cand.pos;
          freq <= cmd.cand.freq;
          sync <= cmd.cfg.sync;
          sync_len <= cmd.cfg.sync_len;
          rows <= cmd.cfg.rows;
          cols <= cmd.cfg.cols;
          seg <= cmd.cfg.seg;
          slot_len <= cmd.cfg.slot_len;
          num_slots <= cmd.cfg.num_slots;
          pass <= PASS_PROMPT;
          iteration <= 1'b0;
          twin_copy <= 1'b0;
        end
      end
      // The sizes are taken from the registered fields a cycle after acceptance, for timing. The
      // symbols take many more cycles than that before any unit reads them.
      CAN_SYMBOLS: begin
        payload_len <= RC_W'(rows) * RC_W'(cols);
        burst_len <= SYM_CNT_W'(sync_len) + SYM_CNT_W'(rows) * SYM_CNT_W'(cols);
        frame_len   <= (FS_ADDR_W + 1)'(num_slots) * (FS_ADDR_W + 1)'(slot_len) *
            (FS_ADDR_W + 1)'(RA_SPS);
        tau_limit <= POS_W'(num_slots) * POS_W'(slot_len) * POS_W'(64) - POS_W'(1);
      end
      CAN_SETTLE: begin
        if (!est_busy) begin
          if (pass == PASS_PROMPT) pass <= PASS_EARLY;
          else if (pass == PASS_EARLY) pass <= PASS_LATE;
        end
      end
      CAN_UPDATE: begin
        if (update_done) begin
          if (tau_next < 0) tau <= '0;
          else if (tau_next > TAU_W'(tau_limit)) tau <= tau_limit;
          else tau <= POS_W'(tau_next);
          if (tau_next < 0) copy_tau <= '0;
          else if (tau_next > TAU_W'(tau_limit)) copy_tau <= tau_limit;
          else copy_tau <= POS_W'(tau_next);
          if (freq_next > (FREQ_W + 1)'(2 ** (FREQ_W - 1) - 1))
            freq <= FREQ_W'(2 ** (FREQ_W - 1) - 1);
          else if (freq_next < -(FREQ_W + 1)'(2 ** (FREQ_W - 1)))
            freq <= FREQ_W'(-(2 ** (FREQ_W - 1)));
          else freq <= FREQ_W'(freq_next);
          iteration <= 1'b1;
          pass      <= iteration ? PASS_GAIN : PASS_PROMPT;
        end
      end
      CAN_REGEN: begin
        if (regen_done) begin
          if (!twin_copy) begin
            cmd.touch_prev <= TAU_W'(span_lo) < TAU_W'(slot) * TAU_W'({slot_len, 2'd0});
            cmd.touch_next <= TAU_W'(span_hi) >= (TAU_W'(slot) + 1) * TAU_W'({slot_len, 2'd0});
            cmd.twin_touch_prev <= 1'b0;
            cmd.twin_touch_next <= 1'b0;
            twin_copy <= 1'b1;
            if (twin_next < 0) copy_tau <= '0;
            else if (twin_next > TAU_W'(tau_limit)) copy_tau <= tau_limit;
            else copy_tau <= POS_W'(twin_next);
          end else begin
            cmd.twin_touch_prev <= TAU_W'(span_lo) < TAU_W'(twin_slot) * TAU_W'({slot_len, 2'd0});
            cmd.twin_touch_next <= TAU_W'(span_hi) >= (TAU_W'(twin_slot) + 1) * TAU_W'({slot_len, 2'd0});
          end
        end
      end
      default: ;
    endcase
  end

  assign cmd.ready          = state == CAN_IDLE;
  assign cmd.refined.pos    = tau;
  assign cmd.refined.freq   = freq;
  assign cmd.refined.metric = metric;

  // BURST SYMBOLS
  rdm_ra_can_sym u_sym (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (sym_start),
      .sync       (sync),
      .sync_len   (sync_len),
      .rows       (rows),
      .cols       (cols),
      .bits       (cmd.bits),
      .done       (sym_done),
      .est_index  (est_index),
      .est_phase  (est_phase),
      .track_index(track_index),
      .track_phase(track_phase)
  );

  // FRONT END
  rdm_ra_front u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (fe_req_valid),
      .req_ready (fe_req_ready),
      .req_pos   (fe_req_pos),
      .req_freq  (freq),
      .req_first ('0),
      .req_count (SYM_CNT_W'(payload_len)),
      .fs_rd_en  (fe_rd_en),
      .fs_rd_addr(fe_rd_addr),
      .fs_rd_data(fs.rd_data),
      .out_valid (fe_out_valid),
      .out_index (fe_out_index),
      .out_i     (fe_out_i),
      .out_q     (fe_out_q),
      .done      (fe_done)
  );

  // ESTIMATOR
  rdm_ra_can_est u_est (
      .clk         (clk),
      .rst_n       (rst_n),
      .pass_start  (pass_start),
      .pass_kind   (pass),
      .seg_shift   (seg_shift),
      .slope_lag   (slope_lag),
      .payload_len (payload_len),
      .sym_valid   (fe_out_valid),
      .sym_index   (fe_out_index),
      .sym_i       (fe_out_i),
      .sym_q       (fe_out_q),
      .sym_phase   (est_phase),
      .update_start(update_start),
      .gains_start (gains_start),
      .busy        (est_busy),
      .update_done (update_done),
      .gains_done  (gains_done),
      .time_step   (time_step),
      .freq_step   (freq_step),
      .gain_re     (gain_re),
      .gain_im     (gain_im),
      .gain_last   (gain_last),
      .last_len    (last_len),
      .pair_recip  (pair_recip)
  );

  // GAIN TRACK
  rdm_ra_can_track u_track (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (copy_start),
      .sync_len   (SYM_CNT_W'(sync_len)),
      .burst_len  (burst_len),
      .seg        (seg),
      .gain_re    (gain_re),
      .gain_im    (gain_im),
      .gain_last  (gain_last),
      .last_len   (last_len),
      .pair_recip (pair_recip),
      .phase_index(track_index),
      .phase      (track_phase),
      .out_valid  (c_valid),
      .out_ready  (c_ready),
      .out_re     (c_re),
      .out_im     (c_im)
  );

  // REGENERATION AND SUBTRACTION
  logic [POS_W-1:0] rho;

  assign rho = copy_tau + POS_W'({sync_len, 6'd0});

  rdm_ra_can_regen u_regen (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (copy_start),
      .tau      (copy_tau),
      .burst_len(burst_len),
      .frame_len(frame_len),
      .rho      (rho),
      .freq     (freq),
      .done     (regen_done),
      .span_lo  (span_lo),
      .span_hi  (span_hi),
      .c_valid  (c_valid),
      .c_ready  (c_ready),
      .c_re     (c_re),
      .c_im     (c_im),
      .rd_en    (regen_rd_en),
      .rd_addr  (regen_rd_addr),
      .rd_data  (fs.rd_data),
      .wr_en    (fs.wr_en),
      .wr_addr  (fs.wr_addr),
      .wr_data  (fs.wr_data),
      .sat_event(sat_event)
  );

  // SIC PORT
  assign fs.rd_en   = state == CAN_REGEN ? regen_rd_en : fe_rd_en;
  assign fs.rd_addr = state == CAN_REGEN ? FS_SADDR_W'(regen_rd_addr) : fe_rd_addr;

  // EVENTS
  assign evt.cancel_car    = car;
  assign evt.sub_sat_valid = sat_event;
  assign evt.sub_sat_car   = car;

endmodule

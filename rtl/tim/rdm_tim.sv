// Time-shared symbol timing recovery for every channel context.
module rdm_tim
  import rdm_pkg::*;
  import rdm_tim_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic                   clk,
    input logic                   rst_n,
          rdm_pwr_tim_if.sink     in,
          rdm_tim_ddet_if.source  out,
          rdm_burst_fb_if.timing  fb,
          rdm_shadow_rd_if.client shadow,
          rdm_overflow_if.tim     overflow
);

  localparam int unsigned ADDR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned STAGES = 8;
  localparam int unsigned HIST_W = $bits(tim_hist_ctx_t);
  localparam int unsigned LOOP_W = $bits(tim_loop_ctx_t);
  localparam int unsigned PROD_SQ_W = 2 * SAMP_W - 1;

  // PIPELINE CONTROL
  logic            advance;
  logic            accept;
  logic            hazard;
  logic            fb_wait;
  logic            out_block;
  logic            marker_busy;
  logic [STAGES:1] stage_valid;
  logic [CH_W-1:0] stage_ch     [STAGES+1];
  logic [STAGES:1] stage_marker;

  tim_item_t            s1_item;
  tim_item_t            s2_item;
  tim_item_t            s3_item;
  tim_item_t            s4_item;
  tim_item_t            s5_item;
  tim_item_t            s6_item;
  logic      [CH_W-1:0] s7_ch;
  logic      [CH_W-1:0] s8_ch;
  logic                 s7_marker;
  logic                 s8_marker;
  logic                 s7_present;
  logic                 s8_present;

  assign stage_ch[0] = in.hdr.ch;
  assign stage_ch[1] = s1_item.hdr.ch;
  assign stage_ch[2] = s2_item.hdr.ch;
  assign stage_ch[3] = s3_item.hdr.ch;
  assign stage_ch[4] = s4_item.hdr.ch;
  assign stage_ch[5] = s5_item.hdr.ch;
  assign stage_ch[6] = s6_item.hdr.ch;
  assign stage_ch[7] = s7_ch;
  assign stage_ch[8] = s8_ch;

  assign stage_marker[1] = s1_item.hdr.kind == KIND_APPLY;
  assign stage_marker[2] = s2_item.hdr.kind == KIND_APPLY;
  assign stage_marker[3] = s3_item.hdr.kind == KIND_APPLY;
  assign stage_marker[4] = s4_item.hdr.kind == KIND_APPLY;
  assign stage_marker[5] = s5_item.hdr.kind == KIND_APPLY;
  assign stage_marker[6] = s6_item.hdr.kind == KIND_APPLY;
  assign stage_marker[7] = s7_marker;
  assign stage_marker[8] = s8_marker;

  // A channel has at most one item in flight, so every context read sees the last write.
  always_comb begin
    hazard      = 1'b0;
    marker_busy = 1'b0;
    for (int stage = 1; stage <= STAGES; stage++) begin
      hazard      = hazard || (stage_valid[stage] && stage_ch[stage] == stage_ch[0]);
      marker_busy = marker_busy || (stage_valid[stage] && stage_marker[stage]);
    end
  end

  // The stall stops every stage together, and the output queue drains on its own.
  assign advance = !fb_wait && !out_block;

  // Both context RAMs have one port, so a read waits for cycles without a write.
  logic marker_ready;

  assign in.ready = rst_n && advance && !stage_valid[2] && !stage_valid[STAGES] && !hazard &&
      (in.hdr.kind == KIND_DATA || marker_ready);
  assign accept = in.valid && in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-1:1], accept};
    end
  end

  // SHADOW LOAD FOR MARKERS
  typedef enum logic [1:0] {
    LOAD_IDLE = 2'd0,
    LOAD_REQ  = 2'd1,
    LOAD_WAIT = 2'd2,
    LOAD_HELD = 2'd3
  } load_state_e;

  load_state_e            load_state;
  logic        [CH_W-1:0] load_ch;
  tim_cfg_t               load_cfg;  // held until the marker leaves S8

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state <= LOAD_IDLE;
    end else begin
      unique case (load_state)
        LOAD_IDLE: begin
          if (in.valid && in.hdr.kind == KIND_APPLY && !marker_busy) begin
            load_state <= LOAD_REQ;
          end
        end
        LOAD_REQ: begin
          if (shadow.gnt) begin
            load_state <= LOAD_WAIT;
          end
        end
        LOAD_WAIT: begin
          if (shadow.rvalid) begin
            load_state <= LOAD_HELD;
          end
        end
        default: begin
          if (accept) begin
            load_state <= LOAD_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load_state == LOAD_IDLE) begin
      load_ch <= in.hdr.ch;
    end
    if (load_state == LOAD_WAIT && shadow.rvalid) begin
      load_cfg <= timing_cfg(shadow.rdata);
    end
  end

  assign marker_ready = load_state == LOAD_HELD;
  assign shadow.req   = load_state == LOAD_REQ;
  assign shadow.ch    = load_ch;
  assign shadow.word  = 4'(SH_TIMING);

  // CONTEXT STORES
  logic                       hist_write;
  logic                       loop_write;
  logic          [ADDR_W-1:0] read_addr;
  logic          [ADDR_W-1:0] s2_addr;
  logic          [ADDR_W-1:0] s8_addr;
  tim_hist_ctx_t              hist_rdata;
  tim_hist_ctx_t              hist_wdata;
  tim_loop_ctx_t              loop_rdata;
  tim_loop_ctx_t              loop_wdata;

  assign read_addr  = in.hdr.ch[ADDR_W-1:0];
  assign s2_addr    = s2_item.hdr.ch[ADDR_W-1:0];
  assign s8_addr    = s8_ch[ADDR_W-1:0];
  assign hist_write = stage_valid[2] && advance;
  assign loop_write = stage_valid[STAGES] && advance;

  rdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH(HIST_W)
  ) u_hist_ram (
      .clk  (clk),
      .en   (accept || hist_write),
      .we   (hist_write),
      .addr (hist_write ? s2_addr : read_addr),
      .wdata(hist_wdata),
      .wmask({HIST_W{1'b1}}),
      .rdata(hist_rdata)
  );

  rdm_ram_1p #(
      .DEPTH(NUM_CH),
      .WIDTH(LOOP_W)
  ) u_loop_ram (
      .clk  (clk),
      .en   (accept || loop_write),
      .we   (loop_write),
      .addr (loop_write ? s8_addr : read_addr),
      .wdata(loop_wdata),
      .wmask({LOOP_W{1'b1}}),
      .rdata(loop_rdata)
  );

  // S1: ITEM AND SQUARES
  logic [PROD_SQ_W-1:0] s2_square_i;
  logic [PROD_SQ_W-1:0] s2_square_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*SAMP_W-1:0] square_i;  // a square is never negative, so the sign bit is spare
  logic signed [2*SAMP_W-1:0] square_q;
  /* verilator lint_on UNUSEDSIGNAL */

  tim_sample_t s1_x;
  tim_sample_t s2_x;

  always_ff @(posedge clk) begin
    if (advance) begin
      s1_item.hdr     <= in.hdr;
      s1_item.present <= in.present;
      s1_item.level   <= in.level;
      s1_x.i          <= in.i;
      s1_x.q          <= in.q;
    end
  end

  assign square_i = s1_x.i * s1_x.i;
  assign square_q = s1_x.q * s1_x.q;

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_item     <= s1_item;
      s2_x        <= s1_x;
      s2_square_i <= square_i[PROD_SQ_W-1:0];
      s2_square_q <= square_q[PROD_SQ_W-1:0];
    end
  end

  // S2: CONTEXT, EMISSION AND FRAMER FEEDBACK
  tim_hist_ctx_t               s2_hist;
  tim_loop_ctx_t               s2_loop;
  logic                        s2_emit;
  logic                        s2_track;
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [PROD_SQ_W:0] square_sum;  // I^2 + Q^2, of which the timing wave drops two bits
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (advance) begin
      s2_hist <= hist_rdata;
      s2_loop <= loop_rdata;
    end
  end

  assign s2_emit = !stage_marker[2] && s2_loop.skip == '0;

  // The framer's state is taken through one register, tagged with the channel it belongs to.
  logic [     CH_W-1:0] fb_ch_q;
  logic                 fb_epoch_q;
  logic [ SYMCNT_W-1:0] fb_consumed_q;
  logic [HISTORY_W-1:0] fb_history_q;
  logic [   NUM_CH-1:0] epoch;
  logic [ SYMCNT_W-1:0] fb_lead;
  logic                 fb_ready;

  logic                 fb_epoch   [NUM_CH];
  logic [ SYMCNT_W-1:0] fb_consumed[NUM_CH];
  logic [HISTORY_W-1:0] fb_history [NUM_CH];

  // Only this build's channels are taken from the interface, whatever size it was given.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_fb
    assign fb_epoch[ch]    = fb.epoch[ch];
    assign fb_consumed[ch] = fb.consumed[ch];
    assign fb_history[ch]  = fb.history[ch];
  end

  always_ff @(posedge clk) begin
    fb_ch_q       <= s2_item.hdr.ch;
    fb_epoch_q    <= fb_epoch[s2_addr];
    fb_consumed_q <= fb_consumed[s2_addr];
    fb_history_q  <= fb_history[s2_addr];
  end

  assign fb_lead = s2_loop.sym_count - fb_consumed_q;
  assign fb_ready = fb_ch_q == s2_item.hdr.ch && fb_epoch_q == epoch[s2_addr] &&
      fb_lead < SYMCNT_W'(F_DELAY);
  assign fb_wait = stage_valid[2] && s2_emit && s2_loop.past_f && !fb_ready;
  assign s2_track = s2_loop.past_f && fb_history_q[3'(F_DELAY-1)-fb_lead[2:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (stage_valid[2] && advance && stage_marker[2]) begin
      epoch[s2_addr] <= !epoch[s2_addr];
    end
  end

  always_comb begin
    hist_wdata = '0;
    if (!stage_marker[2]) begin
      hist_wdata.hist    = {s2_hist.hist[HIST_LEN-2:0], s2_x};
      hist_wdata.phase   = s2_hist.phase + 1'b1;
      hist_wdata.present = s2_item.present;
    end
  end

  assign square_sum = {1'b0, s2_square_i} + {1'b0, s2_square_q};

  // FARROW INTERPOLATORS
  tim_sample_t             xm_a;
  tim_sample_t             xm_b;
  tim_sample_t             xm_c;
  tim_sample_t             xm_d;
  tim_sample_t             xp_d;
  logic signed [ISI_W-1:0] s6_xm_i;
  logic signed [ISI_W-1:0] s6_xm_q;
  logic signed [ISI_W-1:0] s6_xp_i;
  logic signed [ISI_W-1:0] s6_xp_q;
  logic        [ MU_W-1:0] s2_mu;

  assign xm_a  = s2_hist.hist[4];
  assign xm_b  = s2_hist.hist[3];
  assign xm_c  = s2_hist.hist[2];
  assign xm_d  = s2_hist.hist[1];
  assign xp_d  = s2_x;
  assign s2_mu = s2_loop.tau[MU_W-1:0];

  rdm_tim_farrow u_farrow_xm_i (
      .clk   (clk),
      .enable(advance),
      .a     (xm_a.i),
      .b     (xm_b.i),
      .c     (xm_c.i),
      .d     (xm_d.i),
      .mu    (s2_mu),
      .result(s6_xm_i)
  );

  rdm_tim_farrow u_farrow_xm_q (
      .clk   (clk),
      .enable(advance),
      .a     (xm_a.q),
      .b     (xm_b.q),
      .c     (xm_c.q),
      .d     (xm_d.q),
      .mu    (s2_mu),
      .result(s6_xm_q)
  );

  rdm_tim_farrow u_farrow_xp_i (
      .clk   (clk),
      .enable(advance),
      .a     (xm_c.i),
      .b     (xm_d.i),
      .c     (s2_hist.hist[0].i),
      .d     (xp_d.i),
      .mu    (s2_mu),
      .result(s6_xp_i)
  );

  rdm_tim_farrow u_farrow_xp_q (
      .clk   (clk),
      .enable(advance),
      .a     (xm_c.q),
      .b     (xm_d.q),
      .c     (s2_hist.hist[0].q),
      .d     (xp_d.q),
      .mu    (s2_mu),
      .result(s6_xp_q)
  );

  // S3 AND S4: TIMING WAVE
  tim_loop_ctx_t            s3_loop;
  logic          [SQ_W-1:0] s3_square;
  logic          [     1:0] s3_phase;
  logic                     s3_prev_present;
  logic                     s3_emit;
  logic                     s3_track;
  logic                     s3_clear;

  always_ff @(posedge clk) begin
    if (advance) begin
      s3_item         <= s2_item;
      s3_loop         <= s2_loop;
      s3_square       <= square_sum[SQ_W+1:2];
      s3_phase        <= s2_hist.phase;
      s3_prev_present <= s2_hist.present;
      s3_emit         <= s2_emit;
      s3_track        <= s2_track;
    end
  end

  // Averages restart on a rise of present only while the loop acquires.
  assign s3_clear = s3_item.present && !s3_prev_present && !s3_loop.track;

  logic signed [WAVE_W-1:0] wave_re;
  logic signed [WAVE_W-1:0] wave_im;
  logic        [ PWR_W-1:0] wave_pwr;

  rdm_tim_wave u_wave (
      .clk      (clk),
      .enable   (advance),
      .square   (s3_square),
      .phase    (s3_phase),
      .present  (s3_item.present),
      .clear    (s3_clear),
      .w_re     (s3_loop.w_re),
      .w_im     (s3_loop.w_im),
      .pwr      (s3_loop.pwr),
      .w_re_next(wave_re),
      .w_im_next(wave_im),
      .pwr_next (wave_pwr)
  );

  tim_loop_ctx_t s4_loop;
  tim_loop_ctx_t s4_loop_next;
  logic          s4_emit;
  logic          s4_track;

  always_ff @(posedge clk) begin
    if (advance) begin
      s4_item  <= s3_item;
      s4_loop  <= s3_loop;
      s4_emit  <= s3_emit;
      s4_track <= s3_track;
    end
  end

  always_comb begin
    s4_loop_next      = s4_loop;
    s4_loop_next.w_re = wave_re;
    s4_loop_next.w_im = wave_im;
    s4_loop_next.pwr  = wave_pwr;
  end

  // S5 TO S7: PHASE DETECTOR
  tim_loop_ctx_t s5_loop;
  tim_loop_ctx_t s6_loop;
  tim_loop_ctx_t s7_loop;
  tim_loop_ctx_t s8_loop;
  logic          s5_emit;
  logic          s6_emit;
  logic          s7_emit;
  logic          s8_emit;
  logic          s5_track;
  logic          s6_track;
  logic          s7_track;
  logic          s8_track;
  logic          s8_vote_up;
  logic          s8_vote_down;

  always_ff @(posedge clk) begin
    if (advance) begin
      s5_item    <= s4_item;
      s5_loop    <= s4_loop_next;
      s5_emit    <= s4_emit;
      s5_track   <= s4_track;
      s6_item    <= s5_item;
      s6_loop    <= s5_loop;
      s6_emit    <= s5_emit;
      s6_track   <= s5_track;
      s7_ch      <= s6_item.hdr.ch;
      s7_marker  <= stage_marker[6];
      s7_present <= s6_item.present;
      s7_loop    <= s6_loop;
      s7_emit    <= s6_emit;
      s7_track   <= s6_track;
      s8_ch      <= s7_ch;
      s8_marker  <= s7_marker;
      s8_present <= s7_present;
      s8_loop    <= s7_loop;
      s8_emit    <= s7_emit;
      s8_track   <= s7_track;
    end
  end

  rdm_tim_ped u_ped (
      .clk      (clk),
      .enable   (advance),
      .w_re     (s5_loop.w_re),
      .w_im     (s5_loop.w_im),
      .pwr      (s5_loop.pwr),
      .tau      (s5_loop.tau),
      .vote_up  (s8_vote_up),
      .vote_down(s8_vote_down)
  );

  // S6: OUTPUT
  tim_sym_t s6_sym;
  logic     s6_push;
  logic     queue_full;
  logic     queue_overflow;
  tim_sym_t queue_head;

  always_comb begin
    s6_sym     = '0;
    s6_sym.hdr = s6_item.hdr;
    if (!stage_marker[6]) begin
      s6_sym.xm_i    = s6_xm_i;
      s6_sym.xm_q    = s6_xm_q;
      s6_sym.xp_i    = s6_xp_i;
      s6_sym.xp_q    = s6_xp_q;
      s6_sym.present = s6_item.present;
      s6_sym.level   = s6_item.level;
      s6_sym.track   = s6_track;
    end
  end

  assign s6_push   = stage_valid[6] && (s6_emit || stage_marker[6]) && advance;
  assign out_block = stage_valid[6] && (s6_emit || stage_marker[6]) && queue_full;

  rdm_tim_outq u_outq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s6_push),
      .push_data (s6_sym),
      .full      (queue_full),
      .pop       (out.valid && out.ready),
      .head_valid(out.valid),
      .head_data (queue_head),
      .overflow  (queue_overflow)
  );

  assign out.hdr           = queue_head.hdr;
  assign out.xm_i          = queue_head.xm_i;
  assign out.xm_q          = queue_head.xm_q;
  assign out.xp_i          = queue_head.xp_i;
  assign out.xp_q          = queue_head.xp_q;
  assign out.present       = queue_head.present;
  assign out.level         = queue_head.level;
  assign out.track         = queue_head.track;
  assign overflow.tim_flag = queue_overflow;

  // S8: LOOP UPDATE AND WRITE BACK
  // The loop context goes to the RAM straight from the update, without a register, so that
  // the write stays in S8 and the input keeps its cadence of one item every 3 cycles.
  tim_loop_ctx_t s8_loop_next;

  rdm_tim_loop u_loop (
      .ctx      (s8_loop),
      .emit     (s8_emit),
      .track    (s8_track),
      .present  (s8_present),
      .vote_up  (s8_vote_up),
      .vote_down(s8_vote_down),
      .ctx_next (s8_loop_next)
  );

  assign loop_wdata = stage_marker[8] ? restart_ctx(load_cfg) : s8_loop_next;

endmodule

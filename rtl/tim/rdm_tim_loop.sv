// Random-walk loop, fade rule and next symbol position of one item.
module rdm_tim_loop
  import rdm_pkg::*;
  import rdm_tim_pkg::*;
(
    input  tim_loop_ctx_t ctx,
    input  logic          emit,       // this sample emits a symbol
    input  logic          track,      // loop mode of that symbol
    input  logic          present,
    input  logic          vote_up,
    input  logic          vote_down,
    output tim_loop_ctx_t ctx_next
);

  localparam int unsigned STEP_W = 4;  // signed step, ACQ_STEP at most 7
  localparam int unsigned SPAN_W = 6;  // mu + 32 + step
  localparam int unsigned SUM_W = VOTE_W + 1;
  localparam int unsigned DOUBLE_W = NSIZE_W + 1;
  localparam int unsigned SYMBOL_EIGHTHS = 32;

  // VOTE COUNTER
  logic signed [ SUM_W-1:0] vote;
  logic signed [ SUM_W-1:0] vote_sum;
  logic signed [ SUM_W-1:0] limit;
  logic signed [STEP_W-1:0] acq_step;
  logic signed [STEP_W-1:0] step;
  logic signed [VOTE_W-1:0] votes_next;

  assign vote     = vote_up ? SUM_W'(1) : (vote_down ? -SUM_W'(1) : '0);
  assign vote_sum = SUM_W'(ctx.votes) + vote;
  assign limit    = $signed(SUM_W'(ctx.n_size));
  assign acq_step = $signed(STEP_W'(ctx.cfg.acq_step));

  always_comb begin
    step       = '0;
    votes_next = '0;
    if (!track) begin
      if (vote_up) begin
        step = acq_step;
      end else if (vote_down) begin
        step = -acq_step;
      end
    end else if (vote_sum >= limit) begin
      step = STEP_W'(1);
    end else if (vote_sum <= -limit) begin
      step = -STEP_W'(1);
    end else begin
      votes_next = vote_sum[VOTE_W-1:0];
    end
  end

  // FADE RULE
  logic [FADE_W:0] fade_base;
  logic [FADE_W:0] fade_count;
  logic [NSIZE_W-1:0] n_size;
  logic [DOUBLE_W-1:0] n_double;
  logic [NSIZE_W-1:0] n_half;

  assign n_double = {ctx.n_size, 1'b0};
  assign n_half = ctx.n_size >> 1;
  assign fade_base = (present != ctx.sym_present) ? '0 : {1'b0, ctx.fade_count};

  always_comb begin
    fade_count = fade_base;
    n_size     = ctx.n_size;
    if (!track) begin
      fade_count = '0;
      n_size     = NSIZE_W'(ctx.cfg.n_track);
    end else if (!present || ctx.n_size > NSIZE_W'(ctx.cfg.n_track)) begin
      fade_count = fade_base + 1'b1;
      if (fade_count >= {1'b0, ctx.cfg.fade_step}) begin
        fade_count = '0;
        if (!present) begin
          n_size = (n_double > DOUBLE_W'(ctx.cfg.n_max)) ? ctx.cfg.n_max : n_double[NSIZE_W-1:0];
        end else begin
          n_size = (n_half < NSIZE_W'(ctx.cfg.n_track)) ? NSIZE_W'(ctx.cfg.n_track) : n_half;
        end
      end
    end
  end

  // NEXT POSITION
  logic [SPAN_W-1:0] span;

  assign span = SPAN_W'(ctx.tau[MU_W-1:0]) + SPAN_W'(SYMBOL_EIGHTHS) + SPAN_W'(step);

  always_comb begin
    ctx_next = ctx;
    if (emit) begin
      ctx_next.votes       = votes_next;
      ctx_next.fade_count  = fade_count[FADE_W-1:0];
      ctx_next.n_size      = n_size;
      ctx_next.track       = track;
      ctx_next.sym_present = present;
      ctx_next.sym_count   = ctx.sym_count + 1'b1;
      ctx_next.past_f      = ctx.past_f || ctx.sym_count == SYMCNT_W'(F_DELAY - 1);
      ctx_next.tau         = ctx.tau + TAU_W'(step);
      ctx_next.skip        = SKIP_W'((span >> 3) - 1'b1);
    end else begin
      ctx_next.skip = ctx.skip - 1'b1;
    end
  end

endmodule

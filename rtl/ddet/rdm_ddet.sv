// Doppler estimate, pseudo-matched filter and differential detector, one symbol at a time.
module rdm_ddet
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic                  clk,
    input logic                  rst_n,
          rdm_tim_ddet_if.sink   in,
          rdm_ddet_frm_if.source out,
          rdm_overflow_if.ddet   overflow
);

  localparam int unsigned CTX_ADDR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned ZAVG_W = 40;  // Doppler average, a rail
  localparam int unsigned ZPROD_W = 37;  // data-stripped product, a rail
  localparam int unsigned Y_W = 20;  // pseudo-matched filter output
  localparam int unsigned D_W = 41;  // differential product
  localparam int unsigned PHASOR_W = 16;
  localparam int unsigned MUL_W = 21;
  localparam int unsigned PROD_W = 2 * MUL_W;
  localparam int unsigned HALF_W = 21;  // wide sums are split here with a registered carry
  localparam int unsigned D2_W = 13;  // residual-corrected symbol
  localparam int unsigned LEVEL_FRAC = 8;  // fraction bits of the slow level
  localparam int unsigned LEVEL_K = 5;
  localparam int unsigned SLOW_W = LEVEL_W + LEVEL_FRAC;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned INQ_DEPTH = NUM_CH;
  localparam int unsigned INQ_ADDR_W = (INQ_DEPTH > 1) ? $clog2(INQ_DEPTH) : 1;
  localparam int unsigned INQ_CNT_W = $clog2(INQ_DEPTH + 1);
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned PRE_MAX = (1 << (DET_PRE_W - 1)) - 1;

  localparam logic signed [2*MUL_W-1:0] PRE_HIGH = (2 * MUL_W)'(PRE_MAX);
  localparam logic signed [2*MUL_W-1:0] PRE_LOW = -(2 * MUL_W)'(PRE_MAX + 1);

  typedef struct packed {
    item_hdr_t               hdr;
    logic signed [ISI_W-1:0] xm_i;
    logic signed [ISI_W-1:0] xm_q;
    logic signed [ISI_W-1:0] xp_i;
    logic signed [ISI_W-1:0] xp_q;
    logic                    present;
    logic [LEVEL_W-1:0]      level;
    logic                    track;
  } in_item_t;

  typedef struct packed {
    logic signed [ZAVG_W-1:0] zavg_i;
    logic signed [ZAVG_W-1:0] zavg_q;
    logic signed [Y_W-1:0]    y_i;
    logic signed [Y_W-1:0]    y_q;
    logic                     present;
    logic                     track;
    logic [SLOW_W-1:0]        slow;     // slow level exponent average
  } ctx_t;

  localparam int unsigned CTX_W = $bits(ctx_t);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_FETCH,
    ST_READ,
    ST_ZMUL,
    ST_ZSUM,
    ST_ZDIFF,
    ST_ZAVG,
    ST_ZHIGH,
    ST_PHASE,
    ST_TMUL,
    ST_DMUL,
    ST_DSUM,
    ST_SCALE,
    ST_CLAMP,
    ST_UMUL,
    ST_LIMIT,
    ST_SOFT,
    ST_EMIT
  } state_e;

  typedef struct packed {
    item_hdr_t                hdr;
    logic signed [SOFT_W-1:0] soft_i;
    logic signed [SOFT_W-1:0] soft_q;
    logic                     present;
  } out_item_t;

  state_e state;
  logic   step;

  // SYMBOL REGISTERS
  item_hdr_t                 hdr;
  logic signed [  ISI_W-1:0] xm_i;
  logic signed [  ISI_W-1:0] xm_q;
  logic signed [  ISI_W-1:0] xp_i;
  logic signed [  ISI_W-1:0] xp_q;
  logic                      present;
  logic        [LEVEL_W-1:0] level;
  logic                      track;

  // CHANNEL CONTEXT
  logic signed [ZAVG_W-1:0] zavg_i;
  logic signed [ZAVG_W-1:0] zavg_q;
  logic signed [   Y_W-1:0] yprev_i;
  logic signed [   Y_W-1:0] yprev_q;
  logic                     present_prev;
  logic        [SLOW_W-1:0] slow_prev;
  logic        [SLOW_W-1:0] slow;

  // WORKING VALUES
  logic signed [       ZPROD_W-1:0] z_i;
  logic signed [       ZPROD_W-1:0] z_q;
  logic        [          HALF_W:0] z_lo_i;  // low half with its carry
  logic        [          HALF_W:0] z_lo_q;
  logic        [ZPROD_W-HALF_W-1:0] z_hi_a_i;
  logic        [ZPROD_W-HALF_W-1:0] z_hi_b_i;
  logic        [ZPROD_W-HALF_W-1:0] z_hi_a_q;
  logic        [ZPROD_W-HALF_W-1:0] z_hi_b_q;
  logic signed [           Y_W-1:0] y_i;
  logic signed [           Y_W-1:0] y_q;
  logic signed [           D_W-1:0] d_i;
  logic signed [           D_W-1:0] d_q;
  logic        [        PROD_W-1:0] mul_out_inv;  // the subtrahend, inverted at its own width
  logic        [          HALF_W:0] d_lo_i;  // low half with its carry
  logic        [          HALF_W:0] d_lo_q;
  logic        [ PROD_W-HALF_W-1:0] d_hi_a_i;
  logic        [ PROD_W-HALF_W-1:0] d_hi_b_i;
  logic        [ PROD_W-HALF_W-1:0] d_hi_a_q;
  logic        [ PROD_W-HALF_W-1:0] d_hi_b_q;
  logic signed [     DET_PRE_W-1:0] d1_i;
  logic signed [     DET_PRE_W-1:0] d1_q;
  logic signed [        SOFT_W-1:0] soft_i;
  logic signed [        SOFT_W-1:0] soft_q;

  // SHARED MULTIPLIER AND PHASE UNIT
  rdm_ddet_mul_if #(.MUL_W(MUL_W)) mul ();
  rdm_ddet_phase_if #(
      .ZAVG_W  (ZAVG_W),
      .PHASOR_W(PHASOR_W)
  ) phase ();
  logic signed [PROD_W-1:0]    prod [4];
  logic signed [PROD_W-1:0]    mul_out;

  // CONTEXT STORE
  logic ctx_rd_en;
  logic ctx_wr_en;
  ctx_t ctx_wr_data;
  ctx_t ctx_rd_data;
  logic burst_end;

  // OUTPUT QUEUE
  out_item_t                          fifo_mem    [FIFO_DEPTH];
  logic      [$clog2(FIFO_DEPTH)-1:0] fifo_rd_ptr;
  logic      [$clog2(FIFO_DEPTH)-1:0] fifo_wr_ptr;
  logic      [        FIFO_CNT_W-1:0] fifo_count;
  logic                               fifo_push;
  logic                               fifo_pop;
  out_item_t                          fifo_in;

  // INPUT QUEUE
  logic     [INQ_ADDR_W-1:0] inq_wr_ptr;
  logic     [INQ_ADDR_W-1:0] inq_rd_ptr;
  logic     [ INQ_CNT_W-1:0] inq_count;
  logic                      inq_push;
  in_item_t                  inq_wr_data;
  in_item_t                  inq_rd_data;

  logic accept;
  logic accept_marker;
  logic out_of_reset;

  // DOPPLER AVERAGE
  logic signed [     ZAVG_W-1:0] zbase_i;
  logic signed [     ZAVG_W-1:0] zbase_q;
  logic signed [       ZAVG_W:0] zdiff_i;
  logic signed [       ZAVG_W:0] zdiff_q;
  logic        [       ZAVG_W:0] zbase_i_ext;
  logic        [       ZAVG_W:0] zbase_q_ext;
  logic        [       ZAVG_W:0] zbase_i_inv;  // the subtrahend, inverted at its own width
  logic        [       ZAVG_W:0] zbase_q_inv;
  logic        [ZAVG_W-HALF_W:0] z_high_i;  // z above the split, sign extended
  logic        [ZAVG_W-HALF_W:0] z_high_q;
  logic        [       HALF_W:0] zd_lo_i;  // low half of z - base with its carry
  logic        [       HALF_W:0] zd_lo_q;
  logic signed [     ZAVG_W-1:0] zbase_i_q;
  logic signed [     ZAVG_W-1:0] zbase_q_q;
  logic signed [       ZAVG_W:0] zdiff_i_q;
  logic signed [       ZAVG_W:0] zdiff_q_q;
  logic        [       HALF_W:0] zsum_lo_i;
  logic        [       HALF_W:0] zsum_lo_q;
  logic        [ZAVG_W-HALF_W:0] zsum_hi_a_i;
  logic        [ZAVG_W-HALF_W:0] zsum_hi_b_i;
  logic        [ZAVG_W-HALF_W:0] zsum_hi_a_q;
  logic        [ZAVG_W-HALF_W:0] zsum_hi_b_q;

  // ROUNDING HELPERS
  // Rounds by one shift of s - 1, an increment and a final halving, which equals
  // (v + 2^(s-1)) >>> s and needs only one barrel shifter.
  function automatic logic signed [PROD_W-1:0] round_shift(logic signed [PROD_W-1:0] value,
                                                           logic [5:0] shift);
    logic signed [PROD_W:0] partial;
    if (shift == '0) begin
      return value;
    end
    partial = ($signed({value[PROD_W-1], value}) >>> (shift - 6'd1)) + (PROD_W + 1)'(1);
    return PROD_W'(partial >>> 1);
  endfunction

  // No transfer is taken while the unit is in reset.
  always_ff @(posedge clk) begin
    out_of_reset <= rst_n;
  end

  // INPUT QUEUE
  // Symbols of every channel can arrive in one sweep, so the queue holds one per channel.
  assign in.ready = out_of_reset && (inq_count < INQ_CNT_W'(INQ_DEPTH));
  assign inq_push = in.valid && in.ready;

  always_comb begin
    inq_wr_data.hdr     = in.hdr;
    inq_wr_data.xm_i    = in.xm_i;
    inq_wr_data.xm_q    = in.xm_q;
    inq_wr_data.xp_i    = in.xp_i;
    inq_wr_data.xp_q    = in.xp_q;
    inq_wr_data.present = in.present;
    inq_wr_data.level   = in.level;
    inq_wr_data.track   = in.track;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inq_wr_ptr <= '0;
      inq_rd_ptr <= '0;
      inq_count  <= '0;
    end else begin
      if (inq_push) begin
        inq_wr_ptr <= (inq_wr_ptr == INQ_ADDR_W'(INQ_DEPTH - 1)) ? '0 : inq_wr_ptr + 1'b1;
      end
      if (accept) begin
        inq_rd_ptr <= (inq_rd_ptr == INQ_ADDR_W'(INQ_DEPTH - 1)) ? '0 : inq_rd_ptr + 1'b1;
      end
      inq_count <= inq_count + INQ_CNT_W'(inq_push) - INQ_CNT_W'(accept);
    end
  end

  rdm_ram_2p #(
      .DEPTH  (INQ_DEPTH),
      .WIDTH  ($bits(in_item_t)),
      .OUT_REG(1'b1)
  ) u_inq_ram (
      .clk    (clk),
      .wr_en  (inq_push),
      .wr_addr(inq_wr_ptr),
      .wr_data(inq_wr_data),
      .rd_en  (accept),
      .rd_addr(inq_rd_ptr),
      .rd_data(inq_rd_data)
  );

  // ITEM SELECTION
  // An item is taken only with a free output slot, and it leaves before the next is taken.
  assign accept = (state == ST_IDLE) && (inq_count != '0) && (fifo_count < FIFO_CNT_W'(FIFO_DEPTH));
  assign accept_marker = (state == ST_FETCH) && step && (inq_rd_data.hdr.kind == KIND_APPLY);
  assign ctx_rd_en = (state == ST_FETCH) && step && !accept_marker;

  // SEQUENCER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step  <= '0;
    end else begin
      case (state)
        ST_IDLE: begin
          if (accept) begin
            state <= ST_FETCH;
            step  <= 1'b0;
          end
        end
        ST_FETCH: begin
          step <= !step;
          if (step) begin
            state <= accept_marker ? ST_IDLE : ST_READ;
          end
        end
        ST_READ: begin
          step <= !step;
          if (step) begin
            state <= ST_ZMUL;
          end
        end
        ST_ZMUL, ST_TMUL, ST_DMUL, ST_UMUL: begin
          if (mul.done) begin
            state <= (state == ST_ZMUL) ? ST_ZSUM :
                     (state == ST_TMUL) ? ST_DMUL :
                     (state == ST_DMUL) ? ST_DSUM : ST_LIMIT;
          end
        end
        ST_ZSUM:  state <= ST_ZDIFF;
        ST_ZDIFF: state <= ST_ZAVG;
        ST_ZAVG:  state <= ST_ZHIGH;
        ST_ZHIGH: state <= ST_PHASE;
        ST_PHASE: begin
          if (phase.done) begin
            state <= ST_TMUL;
          end
        end
        ST_DSUM:  state <= ST_SCALE;
        ST_SCALE: state <= ST_CLAMP;
        ST_CLAMP: state <= ST_UMUL;
        ST_LIMIT: state <= ST_SOFT;
        ST_SOFT:  state <= ST_EMIT;
        default:  state <= ST_IDLE;
      endcase
    end
  end

  // ITEM CAPTURE, the queue output registered by the wrapper
  always_ff @(posedge clk) begin
    if (state == ST_FETCH && step) begin
      hdr     <= inq_rd_data.hdr;
      xm_i    <= inq_rd_data.xm_i;
      xm_q    <= inq_rd_data.xm_q;
      xp_i    <= inq_rd_data.xp_i;
      xp_q    <= inq_rd_data.xp_q;
      present <= inq_rd_data.present;
      level   <= inq_rd_data.level;
      track   <= inq_rd_data.track;
    end
  end

  // CONTEXT READ, registered by the wrapper
  // The first symbol after a burst zeroes Z whatever its present.
  assign burst_end = !track && ctx_rd_data.track;

  always_ff @(posedge clk) begin
    if (state == ST_READ && step) begin
      yprev_i      <= ctx_rd_data.y_i;
      yprev_q      <= ctx_rd_data.y_q;
      present_prev <= ctx_rd_data.present;
      slow_prev    <= ctx_rd_data.slow;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_READ && step) begin
      zavg_i <= burst_end ? '0 : ctx_rd_data.zavg_i;
      zavg_q <= burst_end ? '0 : ctx_rd_data.zavg_q;
    end else if (state == ST_ZHIGH && present) begin
      zavg_i <= ZAVG_W'({
        zsum_hi_a_i + zsum_hi_b_i + (ZAVG_W + 1 - HALF_W)'(zsum_lo_i[HALF_W]), zsum_lo_i[HALF_W-1:0]
      });
      zavg_q <= ZAVG_W'({
        zsum_hi_a_q + zsum_hi_b_q + (ZAVG_W + 1 - HALF_W)'(zsum_lo_q[HALF_W]), zsum_lo_q[HALF_W-1:0]
      });
    end
  end

  // MULTIPLIER PASSES
  // P1 and P2 go in as the first operand, which leaves every product unchanged.
  always_comb begin
    mul.issue = (state == ST_ZMUL) || (state == ST_TMUL) ||
                (state == ST_DMUL) || (state == ST_UMUL);
    mul.a_re = '0;
    mul.a_im = '0;
    mul.b_re = '0;
    mul.b_im = '0;
    case (state)
      ST_ZMUL: begin
        mul.a_re = MUL_W'(xp_i);
        mul.a_im = MUL_W'(xp_q);
        mul.b_re = MUL_W'(xm_i);
        mul.b_im = MUL_W'(xm_q);
      end
      ST_TMUL: begin
        mul.a_re = MUL_W'(phase.p1_cos);
        mul.a_im = MUL_W'(phase.p1_sin);
        mul.b_re = MUL_W'(xm_i);
        mul.b_im = MUL_W'(xm_q);
      end
      ST_DMUL: begin
        mul.a_re = MUL_W'(y_i);
        mul.a_im = MUL_W'(y_q);
        mul.b_re = MUL_W'(yprev_i);
        mul.b_im = MUL_W'(yprev_q);
      end
      ST_UMUL: begin
        mul.a_re = MUL_W'(phase.p2_cos);
        mul.a_im = MUL_W'(phase.p2_sin);
        mul.b_re = MUL_W'(d1_i);
        mul.b_im = MUL_W'(d1_q);
      end
      default: begin
      end
    endcase
  end

  assign prod[0] = mul.result[0];
  assign prod[1] = mul.result[1];
  assign prod[2] = mul.result[2];
  assign mul_out = mul.result[3];

  rdm_ddet_mul #(
      .MUL_W(MUL_W)
  ) u_mul (
      .clk  (clk),
      .rst_n(rst_n),
      .pass (mul)
  );

  // DATA STRIPPING AND DOPPLER AVERAGE
  always_ff @(posedge clk) begin
    if (state == ST_ZMUL && mul.done) begin
      z_lo_i <= (HALF_W + 1)'(prod[0][HALF_W-1:0]) + (HALF_W + 1)'(prod[1][HALF_W-1:0]);
      z_lo_q   <= (HALF_W + 1)'(prod[2][HALF_W-1:0]) + (HALF_W + 1)'(mul_out_inv[HALF_W-1:0]) +
                  (HALF_W + 1)'(1);
      z_hi_a_i <= prod[0][ZPROD_W-1:HALF_W];
      z_hi_b_i <= prod[1][ZPROD_W-1:HALF_W];
      z_hi_a_q <= prod[2][ZPROD_W-1:HALF_W];
      z_hi_b_q <= mul_out_inv[ZPROD_W-1:HALF_W];
    end
    if (state == ST_ZSUM) begin
      zd_lo_i <= (HALF_W + 1)'(z_lo_i[HALF_W-1:0]) + (HALF_W + 1)'(zbase_i_inv[HALF_W-1:0]) +
                 (HALF_W + 1)'(1);
      zd_lo_q <= (HALF_W + 1)'(z_lo_q[HALF_W-1:0]) + (HALF_W + 1)'(zbase_q_inv[HALF_W-1:0]) +
                 (HALF_W + 1)'(1);
      z_i <= {z_hi_a_i + z_hi_b_i + (ZPROD_W - HALF_W)'(z_lo_i[HALF_W]), z_lo_i[HALF_W-1:0]};
      z_q <= {z_hi_a_q + z_hi_b_q + (ZPROD_W - HALF_W)'(z_lo_q[HALF_W]), z_lo_q[HALF_W-1:0]};
    end
  end

  always_comb begin
    if (!track && !present_prev) begin
      zbase_i = '0;
      zbase_q = '0;
    end else begin
      zbase_i = zavg_i;
      zbase_q = zavg_q;
    end
    zdiff_i = $signed({z_high_i + zbase_i_inv[ZAVG_W:HALF_W] +
                       (ZAVG_W + 1 - HALF_W)'(zd_lo_i[HALF_W]), zd_lo_i[HALF_W-1:0]}) >>> DOP_K;
    zdiff_q = $signed({z_high_q + zbase_q_inv[ZAVG_W:HALF_W] +
                       (ZAVG_W + 1 - HALF_W)'(zd_lo_q[HALF_W]), zd_lo_q[HALF_W-1:0]}) >>> DOP_K;
  end

  // The base is chosen with the products. The difference takes its low half in ZSUM and its
  // high half in ZDIFF, and the sum takes two cycles with a registered carry.
  // The difference and sum registers load every cycle because synthesis otherwise shares one
  // adder between ZDIFF and ZAVG behind a state decode, which misses the clock. Their inputs
  // are steady from ZDIFF to the end of ZHIGH.
  assign zbase_i_ext = (ZAVG_W + 1)'(zbase_i_q);
  assign zbase_q_ext = (ZAVG_W + 1)'(zbase_q_q);
  assign zbase_i_inv = ~zbase_i_ext;
  assign zbase_q_inv = ~zbase_q_ext;
  assign z_high_i    = (ZAVG_W + 1 - HALF_W)'(z_i >>> HALF_W);
  assign z_high_q    = (ZAVG_W + 1 - HALF_W)'(z_q >>> HALF_W);

  always_ff @(posedge clk) begin
    if (state == ST_ZMUL && mul.done) begin
      zbase_i_q <= zbase_i;
      zbase_q_q <= zbase_q;
    end
  end

  always_ff @(posedge clk) begin
    zdiff_i_q   <= zdiff_i;
    zdiff_q_q   <= zdiff_q;
    zsum_lo_i   <= (HALF_W + 1)'(zbase_i_ext[HALF_W-1:0]) + (HALF_W + 1)'(zdiff_i_q[HALF_W-1:0]);
    zsum_lo_q   <= (HALF_W + 1)'(zbase_q_ext[HALF_W-1:0]) + (HALF_W + 1)'(zdiff_q_q[HALF_W-1:0]);
    zsum_hi_a_i <= zbase_i_ext[ZAVG_W:HALF_W];
    zsum_hi_b_i <= zdiff_i_q[ZAVG_W:HALF_W];
    zsum_hi_a_q <= zbase_q_ext[ZAVG_W:HALF_W];
    zsum_hi_b_q <= zdiff_q_q[ZAVG_W:HALF_W];
  end

  // DOPPLER PHASE
  assign phase.start = (state == ST_ZHIGH);
  assign phase.z_i   = zavg_i;
  assign phase.z_q   = zavg_q;

  rdm_ddet_phase #(
      .ZAVG_W  (ZAVG_W),
      .PHASOR_W(PHASOR_W)
  ) u_phase (
      .clk  (clk),
      .rst_n(rst_n),
      .phase(phase)
  );

  // PSEUDO-MATCHED FILTER
  always_ff @(posedge clk) begin
    if (state == ST_TMUL && mul.done) begin
      y_i <= Y_W'(xp_i) + Y_W'(round_shift(prod[0] - prod[1], 6'd14));
      y_q <= Y_W'(xp_q) + Y_W'(round_shift(prod[2] + mul_out, 6'd14));
    end
  end

  // DIFFERENTIAL DETECTION
  assign mul_out_inv = ~mul_out;

  always_ff @(posedge clk) begin
    if (state == ST_DMUL && mul.done) begin
      d_lo_i <= (HALF_W + 1)'(prod[0][HALF_W-1:0]) + (HALF_W + 1)'(prod[1][HALF_W-1:0]);
      d_lo_q <= (HALF_W + 1)'(prod[2][HALF_W-1:0]) + (HALF_W + 1)'(mul_out_inv[HALF_W-1:0]) +
                (HALF_W + 1)'(1);
      d_hi_a_i <= prod[0][PROD_W-1:HALF_W];
      d_hi_b_i <= prod[1][PROD_W-1:HALF_W];
      d_hi_a_q <= prod[2][PROD_W-1:HALF_W];
      d_hi_b_q <= mul_out_inv[PROD_W-1:HALF_W];
    end
    if (state == ST_DSUM) begin
      d_i <= D_W'({d_hi_a_i + d_hi_b_i + (PROD_W - HALF_W)'(d_lo_i[HALF_W]), d_lo_i[HALF_W-1:0]});
      d_q <= D_W'({d_hi_a_q + d_hi_b_q + (PROD_W - HALF_W)'(d_lo_q[HALF_W]), d_lo_q[HALF_W-1:0]});
    end
  end

  // LEVEL NORMALIZATION
  // The shift and the clamp take a cycle each to keep the barrel shifter off the compare.
  logic signed [PROD_W-1:0] scaled_i;
  logic signed [PROD_W-1:0] scaled_q;
  logic        [       5:0] level_shift;

  // SLOW LEVEL
  // A symbol in acquisition restarts the average at its own exponent. The average and the
  // shift are known long before SCALE, so ZMUL updates the average and ZSUM rounds it.
  logic signed [   SLOW_W:0] slow_diff;
  logic        [ SLOW_W-1:0] slow_step;
  logic        [LEVEL_W-1:0] slow_exponent;

  assign slow_diff     = $signed({1'b0, level, LEVEL_FRAC'(0)}) - $signed({1'b0, slow_prev});
  assign slow_step     = SLOW_W'(slow_diff >>> LEVEL_K);
  assign slow_exponent = LEVEL_W'((slow + SLOW_W'(1 << (LEVEL_FRAC - 1))) >> LEVEL_FRAC);

  always_ff @(posedge clk) begin
    if (state == ST_ZMUL) begin
      slow <= track ? slow_prev + slow_step : {level, LEVEL_FRAC'(0)};
    end
    if (state == ST_ZSUM) begin
      level_shift <= (slow_exponent > LEVEL_W'(NORM_C)) ? 6'(slow_exponent - LEVEL_W'(NORM_C)) : '0;
    end
  end

  // SCALE shifts by s - 1 (or doubles for s = 0), CLAMP finds the range from the
  // wide value and adds the rounding bit on the narrow one only.
  function automatic logic signed [PROD_W-1:0] pre_shift(logic signed [D_W-1:0] value,
                                                         logic [5:0] shift);
    if (shift == '0) begin
      return PROD_W'(value) <<< 1;
    end
    return PROD_W'(value) >>> (shift - 6'd1);
  endfunction

  function automatic logic signed [DET_PRE_W-1:0] round_clamp(logic signed [PROD_W-1:0] value);
    logic signed [DET_PRE_W+1:0] narrow;
    if (value >= $signed(PROD_W'(2 * PRE_MAX + 1))) begin
      return DET_PRE_W'(PRE_HIGH);
    end
    if (value < -$signed(PROD_W'(2 * PRE_MAX + 3))) begin
      return DET_PRE_W'(PRE_LOW);
    end
    narrow = (DET_PRE_W + 2)'(value) + (DET_PRE_W + 2)'(1);
    return DET_PRE_W'(narrow >>> 1);
  endfunction

  always_ff @(posedge clk) begin
    if (state == ST_SCALE) begin
      scaled_i <= pre_shift(d_i, level_shift);
      scaled_q <= pre_shift(d_q, level_shift);
    end
    if (state == ST_CLAMP) begin
      d1_i <= round_clamp(scaled_i);
      d1_q <= round_clamp(scaled_q);
    end
  end

  // RESIDUAL DOPPLER REMOVAL
  logic signed [D2_W-1:0] d2_i;
  logic signed [D2_W-1:0] d2_q;

  always_ff @(posedge clk) begin
    if (state == ST_UMUL && mul.done) begin
      d2_i <= D2_W'(round_shift(prod[0] - prod[1], 6'd14));
      d2_q <= D2_W'(round_shift(prod[2] + mul_out, 6'd14));
    end
  end

  // SOFT LIMITER
  rdm_ddet_limit #(
      .D2_W(D2_W)
  ) u_limit (
      .clk   (clk),
      .find  (state == ST_LIMIT),
      .apply (state == ST_SOFT),
      .d2_i  (d2_i),
      .d2_q  (d2_q),
      .soft_i(soft_i),
      .soft_q(soft_q)
  );

  // CONTEXT STORE
  always_comb begin
    ctx_wr_en   = 1'b0;
    ctx_wr_data = '{zavg_i, zavg_q, y_i, y_q, present, track, slow};
    if (accept_marker) begin
      ctx_wr_en   = 1'b1;
      ctx_wr_data = '0;
    end else if (state == ST_EMIT) begin
      ctx_wr_en = 1'b1;
    end
  end

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  (CTX_W),
      .OUT_REG(1'b1)
  ) u_ctx_ram (
      .clk    (clk),
      .wr_en  (ctx_wr_en),
      .wr_addr(accept_marker ? CTX_ADDR_W'(inq_rd_data.hdr.ch) : CTX_ADDR_W'(hdr.ch)),
      .wr_data(ctx_wr_data),
      .rd_en  (ctx_rd_en),
      .rd_addr(CTX_ADDR_W'(inq_rd_data.hdr.ch)),
      .rd_data(ctx_rd_data)
  );

  // OUTPUT QUEUE
  always_comb begin
    fifo_push = accept_marker || (state == ST_EMIT);
    if (accept_marker) begin
      fifo_in.hdr     = inq_rd_data.hdr;
      fifo_in.soft_i  = '0;
      fifo_in.soft_q  = '0;
      fifo_in.present = 1'b0;
    end else begin
      fifo_in.hdr     = hdr;
      fifo_in.soft_i  = soft_i;
      fifo_in.soft_q  = soft_q;
      fifo_in.present = present;
    end
  end

  assign fifo_pop = out.valid && out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fifo_rd_ptr <= '0;
      fifo_wr_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
      fifo_count <= fifo_count + FIFO_CNT_W'(fifo_push) - FIFO_CNT_W'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr] <= fifo_in;
    end
  end

  assign out.valid   = (fifo_count != '0);
  assign out.hdr     = fifo_mem[fifo_rd_ptr].hdr;
  assign out.soft_i  = fifo_mem[fifo_rd_ptr].soft_i;
  assign out.soft_q  = fifo_mem[fifo_rd_ptr].soft_q;
  assign out.present = fifo_mem[fifo_rd_ptr].present;

  // Both queues are guarded by ready and credit, so these flag design faults only.
  assign overflow.ddet_flag = (fifo_push && (fifo_count == FIFO_CNT_W'(FIFO_DEPTH)) && !fifo_pop) ||
                              (in.valid && in.ready && inq_count == INQ_CNT_W'(INQ_DEPTH));

endmodule

// Polyphase decimating FIR with four MAC lanes over four delay-line banks.
module rdm_chan_fir
  import rdm_pkg::*;
#(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned BEAT_W = $clog2(FIR_TAPS / FIR_LANES)
) (
    input logic clk,
    input logic rst_n,

    // FIR queue head
    input  logic                      head_valid,
    input  logic        [   CH_W-1:0] head_ch,
    input  logic        [STAMP_W-1:0] head_stamp,
    input  logic                      head_data,
    input  logic                      head_apply,
    input  logic                      head_flush,
    input  rate_e                     head_rate,
    input  logic        [ BANK_W-1:0] head_bank,
    input  logic signed [ SAMP_W-1:0] head_i,
    input  logic signed [ SAMP_W-1:0] head_q,
    output logic                      pop,

    // coefficient RAM
    output logic                        coef_read,
    output logic [   BANK_W+BEAT_W-1:0] coef_addr,
    input  logic [FIR_LANES*COEF_W-1:0] coef_data,

    // output items
    output logic                     out_valid,
    input  logic                     out_ready,
    output item_hdr_t                out_hdr,
    output logic signed [SAMP_W-1:0] out_i,
    output logic signed [SAMP_W-1:0] out_q,
    output logic                     out_overflow
);

  localparam int unsigned CH_ADDR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned RING_W = $clog2(FIR_TAPS);
  localparam int unsigned LINE_W = 2 * SAMP_W;
  localparam int unsigned LANE_W = $clog2(FIR_LANES);
  localparam int unsigned PHASE_W = $clog2(FIR_TAPS / 32);  // phase within the decimation D
  localparam int unsigned ROW_W = RING_W - LANE_W;  // delay-line row within a bank
  localparam int unsigned LINE_A_W = CH_ADDR_W + ROW_W;
  localparam int unsigned CTX_W = RING_W + 1 + 2 + BANK_W;
  localparam int unsigned PROD_W = COEF_W + SAMP_W;
  localparam int unsigned QUAD_W = PROD_W + LANE_W;
  localparam int unsigned HALF_W = SAMP_W / 2;
  localparam int unsigned PART_W = COEF_W + HALF_W + 1;  // signed coefficient by unsigned half
  localparam int unsigned ITEM_W = $bits(item_hdr_t) + 2 * SAMP_W;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CAP = OUT_DEPTH + 3;  // RAM and prefetch entries

  typedef struct packed {
    logic [RING_W-1:0] wp;    // ring index of the next CIC output
    logic              full;  // every tap holds a sample of this set
    rate_e             rate;
    logic [BANK_W-1:0] bank;
  } fir_ctx_t;

  typedef enum logic [1:0] {
    JOB_IDLE  = 2'd0,
    JOB_MAC   = 2'd1,
    JOB_APPLY = 2'd2
  } job_state_e;

  // JOB STATE
  job_state_e               job_state;
  logic       [ BEAT_W-1:0] job_beat;
  logic       [ BEAT_W-1:0] job_last;
  logic       [   CH_W-1:0] job_ch;
  logic       [STAMP_W-1:0] job_stamp;
  logic                     job_flush;
  logic                     job_apply;
  logic       [ RING_W-1:0] job_wp;
  logic                     job_full;
  logic       [ BANK_W-1:0] job_bank;
  logic                     final_beat;

  assign final_beat = (job_state == JOB_APPLY)
                      || (job_state == JOB_MAC && job_beat == job_last && !job_apply);

  // TAKE
  logic                      b_valid;
  logic                      b_beats;
  logic        [   CH_W-1:0] b_ch;
  logic        [STAMP_W-1:0] b_stamp;
  logic                      b_data;
  logic                      b_apply;
  logic                      b_flush;
  rate_e                     b_rate;
  logic        [ BANK_W-1:0] b_bank;
  logic signed [ SAMP_W-1:0] b_i;
  logic signed [ SAMP_W-1:0] b_q;
  logic        [        3:0] out_pending;
  logic                      credit_ok;
  logic                      job_free;

  assign credit_ok = out_pending <= 4'(OUT_CAP - 2);
  assign job_free  = (job_state == JOB_IDLE || final_beat) && !(b_valid && b_beats);
  assign pop       = head_valid && job_free && credit_ok;

  // CONTEXT STORE
  fir_ctx_t ctx_rd_data;
  fir_ctx_t ctx_next;
  fir_ctx_t fwd_ctx;
  logic     fwd_hit;  // the entry in b_ch follows one of the same channel
  logic     ctx_wr_en;

  // A context read that meets the write of the entry before it returns unknown data, which
  // the forwarding path replaces.
  rdm_ram_2p #(
      .DEPTH          (NUM_CH),
      .WIDTH          (CTX_W),
      .ALLOW_COLLISION(1'b1)
  ) u_ctx (
      .clk    (clk),
      .wr_en  (ctx_wr_en),
      .wr_addr(b_ch[CH_ADDR_W-1:0]),
      .wr_data(ctx_next),
      .rd_en  (pop),
      .rd_addr(head_ch[CH_ADDR_W-1:0]),
      .rd_data(ctx_rd_data)
  );

  // ENTRY REGISTER

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      b_ch    <= head_ch;
      b_stamp <= head_stamp;
      b_data  <= head_data;
      b_apply <= head_apply;
      b_flush <= head_flush;
      b_rate  <= head_rate;
      b_bank  <= head_bank;
      b_i     <= head_i;
      b_q     <= head_q;
    end
  end

  // CONTEXT UPDATE
  fir_ctx_t               ctx;
  logic     [PHASE_W-1:0] phase_mask;
  logic     [ BEAT_W-1:0] last_beat;
  logic                   trigger;
  logic     [        1:0] out_count;

  assign ctx = fwd_hit ? fwd_ctx : ctx_rd_data;

  always_comb begin
    unique case (ctx.rate)
      RATE_2400: begin
        phase_mask = 3'b111;
        last_beat  = BEAT_W'(8 * 32 / FIR_LANES - 1);
      end
      RATE_4800: begin
        phase_mask = 3'b011;
        last_beat  = BEAT_W'(4 * 32 / FIR_LANES - 1);
      end
      default: begin
        phase_mask = 3'b001;
        last_beat  = BEAT_W'(2 * 32 / FIR_LANES - 1);
      end
    endcase
  end

  assign trigger   = b_data && ((ctx.wp[PHASE_W-1:0] & phase_mask) == phase_mask);
  assign b_beats   = trigger || b_apply;
  assign out_count = 2'(trigger) + 2'(b_apply);
  assign ctx_wr_en = b_valid;

  always_comb begin
    ctx_next = ctx;
    if (b_apply) begin
      ctx_next.wp   = '0;
      ctx_next.full = 1'b0;
      ctx_next.rate = b_rate;
      ctx_next.bank = b_bank;
    end else if (b_data) begin
      ctx_next.wp   = ctx.wp + RING_W'(1);
      ctx_next.full = ctx.full || (ctx.wp == RING_W'(FIR_TAPS - 1));
    end
  end

  // The channel compare is made a cycle early against the queue head. Only the cycle after a
  // pop uses it, and then b_ch holds that head.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_hit <= 1'b0;
    end else begin
      fwd_hit <= b_valid && (head_ch == b_ch);
    end
  end

  always_ff @(posedge clk) begin
    fwd_ctx <= ctx_next;
  end

  // DELAY LINE
  // Bank b holds the ring indices equal to b modulo 4. The four taps of a beat are four
  // consecutive ring indices, so each bank serves exactly one of them.
  logic [FIR_LANES-1:0] line_write;
  logic [ LINE_A_W-1:0] line_write_addr;
  logic [   LINE_W-1:0] line_write_data;
  logic                 beat_mac;
  logic [ LINE_A_W-1:0] line_read_addr  [FIR_LANES];
  logic [   LINE_W-1:0] line_data       [FIR_LANES];

  assign line_write_addr = {b_ch[CH_ADDR_W-1:0], ctx.wp[RING_W-1:LANE_W]};
  assign line_write_data = {b_q, b_i};

  for (genvar bank = 0; bank < FIR_LANES; bank++) begin : g_line
    assign line_write[bank] = b_valid && b_data && (ctx.wp[LANE_W-1:0] == LANE_W'(bank));

    rdm_ram_2p #(
        .DEPTH  (NUM_CH * FIR_TAPS / FIR_LANES),
        .WIDTH  (LINE_W),
        .OUT_REG(1'b1)
    ) u_line (
        .clk    (clk),
        .wr_en  (line_write[bank]),
        .wr_addr(line_write_addr),
        .wr_data(line_write_data),
        .rd_en  (beat_mac),
        .rd_addr(line_read_addr[bank]),
        .rd_data(line_data[bank])
    );
  end

  // JOB SEQUENCER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
      job_beat  <= '0;
    end else if (b_valid && b_beats) begin
      job_state <= trigger ? JOB_MAC : JOB_APPLY;
      job_beat  <= '0;
    end else begin
      unique case (job_state)
        JOB_MAC: begin
          job_beat <= job_beat + BEAT_W'(1);
          if (job_beat == job_last) begin
            job_state <= job_apply ? JOB_APPLY : JOB_IDLE;
          end
        end
        JOB_APPLY: job_state <= JOB_IDLE;
        default:   job_state <= JOB_IDLE;
      endcase
    end
  end

  // Row of the newest tap in each bank. A bank above the newest lane holds its tap one row
  // earlier.
  logic [ROW_W-1:0] job_row[FIR_LANES];

  always_ff @(posedge clk) begin
    if (b_valid && b_beats) begin
      job_ch    <= b_ch;
      job_stamp <= b_stamp;
      job_flush <= b_flush;
      job_apply <= b_apply;
      job_wp    <= ctx.wp;
      job_full  <= ctx.full;
      job_bank  <= ctx.bank;
      job_last  <= last_beat;
      for (int unsigned bank = 0; bank < FIR_LANES; bank++) begin
        job_row[bank] <= ctx.wp[RING_W-1:LANE_W] - ROW_W'(LANE_W'(bank) > ctx.wp[LANE_W-1:0]);
      end
    end
  end

  // BEAT ISSUE
  // Beat p takes taps 4p to 4p + 3. Tap t sits at ring index wp - t.
  logic [RING_W-1:0] beat_tap[FIR_LANES];

  assign beat_mac = job_state == JOB_MAC;

  for (genvar lane = 0; lane < FIR_LANES; lane++) begin : g_issue
    assign beat_tap[lane]       = {job_beat, LANE_W'(lane)};
    assign line_read_addr[lane] = {job_ch[CH_ADDR_W-1:0], job_row[lane] - job_beat};
  end

  assign coef_read = beat_mac;
  assign coef_addr = {job_bank, job_beat};

  // MAC PIPELINE SIDEBAND
  localparam int unsigned BEAT_STAGES = 8;

  typedef struct packed {
    logic                 mac;
    logic                 apply;
    logic                 first;
    logic                 last;
    logic [LANE_W-1:0]    rotate;   // bank of tap 4p
    logic [FIR_LANES-1:0] use_tap;  // tap 4p + lane is within the fill
    logic [CH_W-1:0]      ch;
    logic [STAMP_W-1:0]   stamp;
    logic                 flush;
  } beat_t;

  beat_t beat_issue;
  beat_t beat_pipe  [1:BEAT_STAGES];
  logic  beat_valid [1:BEAT_STAGES];

  always_comb begin
    beat_issue.mac    = beat_mac;
    beat_issue.apply  = job_state == JOB_APPLY;
    beat_issue.first  = job_beat == '0;
    beat_issue.last   = job_beat == job_last;
    beat_issue.rotate = job_wp[LANE_W-1:0];
    for (int unsigned lane = 0; lane < FIR_LANES; lane++) begin
      beat_issue.use_tap[lane] = job_full || (beat_tap[lane] <= job_wp);
    end
    beat_issue.ch    = job_ch;
    beat_issue.stamp = job_stamp;
    beat_issue.flush = job_flush;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 1; stage <= BEAT_STAGES; stage++) begin
        beat_valid[stage] <= 1'b0;
      end
    end else begin
      beat_valid[1] <= job_state != JOB_IDLE;
      for (int unsigned stage = 2; stage <= BEAT_STAGES; stage++) begin
        beat_valid[stage] <= beat_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    beat_pipe[1] <= beat_issue;
    for (int unsigned stage = 2; stage <= BEAT_STAGES; stage++) begin
      beat_pipe[stage] <= beat_pipe[stage-1];
    end
  end

  // PRODUCTS
  localparam int unsigned OPERANDS = 2 * FIR_LANES;  // I and Q of every lane

  logic signed [COEF_W-1:0] operand_coef  [FIR_LANES];
  logic signed [SAMP_W-1:0] operand_sample[ OPERANDS];  // lane l: I at 2l, Q at 2l + 1
  logic signed [PART_W-1:0] part_upper    [ OPERANDS];
  logic signed [PART_W-1:0] part_lower    [ OPERANDS];

  // Lane l takes its tap from bank (rotate - l) mod 4. Taps outside the fill read as zero, so a
  // restarted channel sees an empty line. Operands are registered ahead of the multipliers, so
  // the tap select and the RAM outputs stay out of the multiply cycle.
  logic [LINE_W-1:0] lane_sample[FIR_LANES];

  always_comb begin
    for (int unsigned lane = 0; lane < FIR_LANES; lane++) begin
      lane_sample[lane] = line_data[LANE_W'(beat_pipe[2].rotate-LANE_W'(lane))];
      if (!beat_pipe[2].use_tap[lane]) begin
        lane_sample[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < FIR_LANES; lane++) begin
      operand_coef[lane]       <= coef_data[lane*COEF_W+:COEF_W];
      operand_sample[2*lane]   <= lane_sample[lane][SAMP_W-1:0];
      operand_sample[2*lane+1] <= lane_sample[lane][LINE_W-1:SAMP_W];
    end
  end

  // Each product is taken as two partial products over the sample halves, which the pair adder
  // sums, because a whole 18 x 16 product in one cycle left little margin.
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < OPERANDS; index++) begin
      part_upper[index] <= operand_coef[index/2] * $signed(operand_sample[index][SAMP_W-1:HALF_W]);
      part_lower[index] <= operand_coef[index/2] * $signed(
          {1'b0, operand_sample[index][HALF_W-1:0]}
      );
    end
  end

  // ACCUMULATE
  logic signed [  PROD_W:0] pair_sum[2] [2];  // rail, lanes 0-1 and 2-3
  logic signed [QUAD_W-1:0] quad_sum[2];

  function automatic logic signed [PROD_W:0] product(logic signed [PART_W-1:0] upper,
                                                     logic signed [PART_W-1:0] lower);
    return ((PROD_W + 1)'(upper) <<< HALF_W) + (PROD_W + 1)'(lower);
  endfunction

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      for (int unsigned half = 0; half < 2; half++) begin
        pair_sum[rail][half] <= product(part_upper[4*half+rail], part_lower[4*half+rail]) +
            product(part_upper[4*half+2+rail], part_lower[4*half+2+rail]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      quad_sum[rail] <= QUAD_W'(pair_sum[rail][0]) + QUAD_W'(pair_sum[rail][1]);
    end
  end

  // The accumulator is split into halves with a registered carry. The upper half runs one beat
  // behind the lower, and the lower half is held one cycle so that both meet at the last stage.
  localparam int unsigned LOW_W = FIR_ACC_W / 2;
  localparam int unsigned HIGH_W = FIR_ACC_W - LOW_W;

  logic signed [FIR_ACC_W-1:0] acc_i;
  logic signed [FIR_ACC_W-1:0] acc_q;
  logic        [FIR_ACC_W-1:0] quad_wide[2];
  logic        [    LOW_W-1:0] acc_low  [2];
  logic        [    LOW_W-1:0] acc_low_q[2];
  logic                        low_carry[2];
  logic        [   HIGH_W-1:0] quad_high[2];
  logic        [   HIGH_W-1:0] acc_high [2];

  assign quad_wide[0] = FIR_ACC_W'(quad_sum[0]);
  assign quad_wide[1] = FIR_ACC_W'(quad_sum[1]);

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      {low_carry[rail], acc_low[rail]} <= (LOW_W + 1)'(beat_pipe[6].first ? '0 : acc_low[rail])
          + (LOW_W + 1)'(quad_wide[rail][LOW_W-1:0]);
      quad_high[rail] <= quad_wide[rail][FIR_ACC_W-1:LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      acc_high[rail] <= (beat_pipe[7].first ? '0 : acc_high[rail]) + quad_high[rail]
          + HIGH_W'(low_carry[rail]);
      acc_low_q[rail] <= acc_low[rail];
    end
  end

  assign acc_i = {acc_high[0], acc_low_q[0]};
  assign acc_q = {acc_high[1], acc_low_q[1]};

  // ROUND AND SATURATE
  localparam int unsigned ROUND_W = FIR_ACC_W - FIR_SHIFT + 1;

  function automatic logic signed [SAMP_W-1:0] round_sat(logic signed [FIR_ACC_W-1:0] acc);
    logic signed [FIR_ACC_W:0] biased;
    logic signed [ROUND_W-1:0] rounded;
    biased  = (FIR_ACC_W + 1)'(acc) + (FIR_ACC_W + 1)'(2 ** (FIR_SHIFT - 1));
    rounded = ROUND_W'(biased >>> FIR_SHIFT);
    if (rounded > ROUND_W'(2 ** (SAMP_W - 1) - 1)) begin
      return SAMP_W'(2 ** (SAMP_W - 1) - 1);
    end else if (rounded < -(ROUND_W'(2 ** (SAMP_W - 1)))) begin
      return SAMP_W'(-(2 ** (SAMP_W - 1)));
    end
    return SAMP_W'(rounded);
  endfunction

  logic                     item_push;
  item_hdr_t                item_hdr;
  logic signed [SAMP_W-1:0] item_i;
  logic signed [SAMP_W-1:0] item_q;
  logic                     item_data_beat;
  logic                     item_apply_beat;

  assign item_data_beat  = beat_valid[BEAT_STAGES] && beat_pipe[BEAT_STAGES].mac && beat_pipe[BEAT_STAGES].last;
  assign item_apply_beat = beat_valid[BEAT_STAGES] && beat_pipe[BEAT_STAGES].apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_push <= 1'b0;
    end else begin
      item_push <= item_data_beat || item_apply_beat;
    end
  end

  always_ff @(posedge clk) begin
    item_hdr.ch    <= beat_pipe[BEAT_STAGES].ch;
    item_hdr.kind  <= item_apply_beat ? KIND_APPLY : KIND_DATA;
    item_hdr.flush <= item_apply_beat && beat_pipe[BEAT_STAGES].flush;
    item_hdr.stamp <= beat_pipe[BEAT_STAGES].stamp;
    item_i         <= item_apply_beat ? '0 : round_sat(acc_i);
    item_q         <= item_apply_beat ? '0 : round_sat(acc_q);
  end

  // OUTPUT QUEUE
  logic [ITEM_W-1:0] out_item;
  logic              out_take;
  logic              out_full;

  assign out_take = out_valid && out_ready;

  rdm_chan_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(ITEM_W)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (item_push),
      .push_data ({item_hdr, item_q, item_i}),
      .full      (out_full),
      .head_valid(out_valid),
      .head_data (out_item),
      .pop       (out_ready),
      // verilator lint_off PINCONNECTEMPTY
      .level     ()                             // the credit count already bounds this queue
      // verilator lint_on PINCONNECTEMPTY
  );

  assign {out_hdr, out_q, out_i} = out_item;
  assign out_overflow            = item_push && out_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_pending <= '0;
    end else begin
      out_pending <= out_pending + 4'((b_valid && b_beats) ? out_count : 2'd0) - 4'(out_take);
    end
  end

endmodule

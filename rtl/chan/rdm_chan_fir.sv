// Polyphase decimating FIR with two MAC lanes over even and odd delay-line banks.
module rdm_chan_fir
  import rdm_pkg::*;
#(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned PAIR_W = $clog2(FIR_TAPS / 2)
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
    output logic                     coef_read,
    output logic [BANK_W+PAIR_W-1:0] coef_addr,
    input  logic [     2*COEF_W-1:0] coef_data,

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
  localparam int unsigned LINE_A_W = CH_ADDR_W + RING_W - 1;
  localparam int unsigned CTX_W = RING_W + 1 + 2 + BANK_W;
  localparam int unsigned PROD_W = COEF_W + SAMP_W;
  localparam int unsigned HALF_W = SAMP_W / 2;
  localparam int unsigned PART_W = COEF_W + HALF_W + 1;  // signed coefficient by unsigned half
  localparam int unsigned ITEM_W = $bits(item_hdr_t) + 2 * SAMP_W;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_CAP = OUT_DEPTH + 3;  // RAM and prefetch entries
  localparam int unsigned LAST_PAIR = FIR_TAPS / 2 - 1;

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
  logic       [ PAIR_W-1:0] job_pair;
  logic       [   CH_W-1:0] job_ch;
  logic       [STAMP_W-1:0] job_stamp;
  logic                     job_flush;
  logic                     job_apply;
  logic       [ RING_W-1:0] job_wp;
  logic                     job_full;
  logic       [ BANK_W-1:0] job_bank;
  logic                     final_beat;

  assign final_beat = (job_state == JOB_APPLY)
                      || (job_state == JOB_MAC && job_pair == PAIR_W'(LAST_PAIR) && !job_apply);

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
  fir_ctx_t       ctx;
  logic     [2:0] phase_mask;
  logic           trigger;
  logic     [1:0] out_count;

  assign ctx = fwd_hit ? fwd_ctx : ctx_rd_data;

  always_comb begin
    unique case (ctx.rate)
      RATE_2400: phase_mask = 3'b111;
      RATE_4800: phase_mask = 3'b011;
      default:   phase_mask = 3'b001;
    endcase
  end

  assign trigger   = b_data && ((ctx.wp[2:0] & phase_mask) == phase_mask);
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
  logic                line_write_even;
  logic                line_write_odd;
  logic [LINE_A_W-1:0] line_write_addr;
  logic [  LINE_W-1:0] line_write_data;
  logic                beat_mac;
  logic [LINE_A_W-1:0] line_read_even;
  logic [LINE_A_W-1:0] line_read_odd;
  logic [  LINE_W-1:0] line_even;
  logic [  LINE_W-1:0] line_odd;

  assign line_write_even = b_valid && b_data && !ctx.wp[0];
  assign line_write_odd  = b_valid && b_data && ctx.wp[0];
  assign line_write_addr = {b_ch[CH_ADDR_W-1:0], ctx.wp[RING_W-1:1]};
  assign line_write_data = {b_q, b_i};

  rdm_ram_2p #(
      .DEPTH  (NUM_CH * FIR_TAPS / 2),
      .WIDTH  (LINE_W),
      .OUT_REG(1'b1)
  ) u_line_even (
      .clk    (clk),
      .wr_en  (line_write_even),
      .wr_addr(line_write_addr),
      .wr_data(line_write_data),
      .rd_en  (beat_mac),
      .rd_addr(line_read_even),
      .rd_data(line_even)
  );

  rdm_ram_2p #(
      .DEPTH  (NUM_CH * FIR_TAPS / 2),
      .WIDTH  (LINE_W),
      .OUT_REG(1'b1)
  ) u_line_odd (
      .clk    (clk),
      .wr_en  (line_write_odd),
      .wr_addr(line_write_addr),
      .wr_data(line_write_data),
      .rd_en  (beat_mac),
      .rd_addr(line_read_odd),
      .rd_data(line_odd)
  );

  // JOB SEQUENCER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
      job_pair  <= '0;
    end else if (b_valid && b_beats) begin
      job_state <= trigger ? JOB_MAC : JOB_APPLY;
      job_pair  <= '0;
    end else begin
      unique case (job_state)
        JOB_MAC: begin
          job_pair <= job_pair + PAIR_W'(1);
          if (job_pair == PAIR_W'(LAST_PAIR)) begin
            job_state <= job_apply ? JOB_APPLY : JOB_IDLE;
          end
        end
        JOB_APPLY: job_state <= JOB_IDLE;
        default:   job_state <= JOB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid && b_beats) begin
      job_ch    <= b_ch;
      job_stamp <= b_stamp;
      job_flush <= b_flush;
      job_apply <= b_apply;
      job_wp    <= ctx.wp;
      job_full  <= ctx.full;
      job_bank  <= ctx.bank;
    end
  end

  // BEAT ISSUE
  logic [RING_W-2:0] line_base;
  logic [RING_W-1:0] tap_even;  // tap 2p
  logic [RING_W-1:0] tap_odd;  // tap 2p+1

  assign beat_mac = job_state == JOB_MAC;
  assign line_base = job_wp[RING_W-1:1] - job_pair;
  assign tap_even = {job_pair, 1'b0};
  assign tap_odd = {job_pair, 1'b1};

  // Taps 2p and 2p+1 always fall in opposite banks; an odd ring index swaps their banks.
  assign line_read_even = {job_ch[CH_ADDR_W-1:0], line_base};
  assign line_read_odd = {
    job_ch[CH_ADDR_W-1:0], job_wp[0] ? line_base : line_base - (RING_W - 1)'(1)
  };

  assign coef_read = beat_mac;
  assign coef_addr = {job_bank, job_pair};

  // MAC PIPELINE SIDEBAND
  localparam int unsigned BEAT_STAGES = 7;

  typedef struct packed {
    logic               mac;
    logic               apply;
    logic               first;
    logic               last;
    logic               swap;
    logic               use_even;  // tap 2p is within the fill
    logic               use_odd;   // tap 2p+1 is within the fill
    logic [CH_W-1:0]    ch;
    logic [STAMP_W-1:0] stamp;
    logic               flush;
  } beat_t;

  beat_t beat_issue;
  beat_t beat_pipe  [1:BEAT_STAGES];
  logic  beat_valid [1:BEAT_STAGES];

  always_comb begin
    beat_issue.mac      = beat_mac;
    beat_issue.apply    = job_state == JOB_APPLY;
    beat_issue.first    = job_pair == '0;
    beat_issue.last     = job_pair == PAIR_W'(LAST_PAIR);
    beat_issue.swap     = job_wp[0];
    beat_issue.use_even = job_full || (tap_even <= job_wp);
    beat_issue.use_odd  = job_full || (tap_odd <= job_wp);
    beat_issue.ch       = job_ch;
    beat_issue.stamp    = job_stamp;
    beat_issue.flush    = job_flush;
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
  logic signed [COEF_W-1:0] coef_even;
  logic signed [COEF_W-1:0] coef_odd;
  logic signed [SAMP_W-1:0] x_even_i;
  logic signed [SAMP_W-1:0] x_even_q;
  logic signed [SAMP_W-1:0] x_odd_i;
  logic signed [SAMP_W-1:0] x_odd_q;
  logic signed [COEF_W-1:0] operand_coef  [2];  // even, odd
  logic signed [SAMP_W-1:0] operand_sample[4];  // even I, even Q, odd I, odd Q
  logic signed [PART_W-1:0] part_upper    [4];
  logic signed [PART_W-1:0] part_lower    [4];

  assign coef_even = coef_data[COEF_W-1:0];
  assign coef_odd  = coef_data[2*COEF_W-1:COEF_W];

  // Taps outside the fill read as zero, so a restarted channel sees an empty line.
  always_comb begin
    logic [LINE_W-1:0] sample_even;
    logic [LINE_W-1:0] sample_odd;
    sample_even = beat_pipe[2].swap ? line_odd : line_even;
    sample_odd  = beat_pipe[2].swap ? line_even : line_odd;
    if (!beat_pipe[2].use_even) begin
      sample_even = '0;
    end
    if (!beat_pipe[2].use_odd) begin
      sample_odd = '0;
    end
    x_even_i = sample_even[SAMP_W-1:0];
    x_even_q = sample_even[LINE_W-1:SAMP_W];
    x_odd_i  = sample_odd[SAMP_W-1:0];
    x_odd_q  = sample_odd[LINE_W-1:SAMP_W];
  end

  // Operands are registered ahead of the multipliers, so the tap select and the RAM outputs
  // stay out of the multiply cycle.
  always_ff @(posedge clk) begin
    operand_coef[0]   <= coef_even;
    operand_coef[1]   <= coef_odd;
    operand_sample[0] <= x_even_i;
    operand_sample[1] <= x_even_q;
    operand_sample[2] <= x_odd_i;
    operand_sample[3] <= x_odd_q;
  end

  // Each product is taken as two partial products over the sample halves, which the pair adder
  // sums, because a whole 18 x 16 product in one cycle left little margin.
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < 4; lane++) begin
      part_upper[lane] <= operand_coef[lane/2] * $signed(operand_sample[lane][SAMP_W-1:HALF_W]);
      part_lower[lane] <= operand_coef[lane/2] * $signed({1'b0, operand_sample[lane][HALF_W-1:0]});
    end
  end

  // ACCUMULATE
  logic signed [     PROD_W:0] pair_i;
  logic signed [     PROD_W:0] pair_q;
  logic signed [FIR_ACC_W-1:0] acc_i;
  logic signed [FIR_ACC_W-1:0] acc_q;

  function automatic logic signed [PROD_W:0] product(logic signed [PART_W-1:0] upper,
                                                     logic signed [PART_W-1:0] lower);
    return ((PROD_W + 1)'(upper) <<< HALF_W) + (PROD_W + 1)'(lower);
  endfunction

  always_ff @(posedge clk) begin
    pair_i <= product(part_upper[0], part_lower[0]) + product(part_upper[2], part_lower[2]);
    pair_q <= product(part_upper[1], part_lower[1]) + product(part_upper[3], part_lower[3]);
  end

  // The accumulator is split into halves with a registered carry. The upper half runs one beat
  // behind the lower, and the lower half is held one cycle so that both meet at stage 7.
  localparam int unsigned LOW_W = FIR_ACC_W / 2;
  localparam int unsigned HIGH_W = FIR_ACC_W - LOW_W;

  logic [FIR_ACC_W-1:0] pair_wide[2];
  logic [    LOW_W-1:0] acc_low  [2];
  logic [    LOW_W-1:0] acc_low_q[2];
  logic                 low_carry[2];
  logic [   HIGH_W-1:0] pair_high[2];
  logic [   HIGH_W-1:0] acc_high [2];

  assign pair_wide[0] = FIR_ACC_W'(pair_i);
  assign pair_wide[1] = FIR_ACC_W'(pair_q);

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      {low_carry[rail], acc_low[rail]} <= (LOW_W + 1)'(beat_pipe[5].first ? '0 : acc_low[rail])
          + (LOW_W + 1)'(pair_wide[rail][LOW_W-1:0]);
      pair_high[rail] <= pair_wide[rail][FIR_ACC_W-1:LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned rail = 0; rail < 2; rail++) begin
      acc_high[rail] <= (beat_pipe[6].first ? '0 : acc_high[rail]) + pair_high[rail]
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

  assign item_data_beat  = beat_valid[7] && beat_pipe[7].mac && beat_pipe[7].last;
  assign item_apply_beat = beat_valid[7] && beat_pipe[7].apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_push <= 1'b0;
    end else begin
      item_push <= item_data_beat || item_apply_beat;
    end
  end

  always_ff @(posedge clk) begin
    item_hdr.ch    <= beat_pipe[7].ch;
    item_hdr.kind  <= item_apply_beat ? KIND_APPLY : KIND_DATA;
    item_hdr.flush <= item_apply_beat && beat_pipe[7].flush;
    item_hdr.stamp <= beat_pipe[7].stamp;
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

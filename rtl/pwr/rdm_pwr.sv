// Per-channel radiometer with detect and fade thresholds.
module rdm_pwr
  import rdm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic                   clk,
    input logic                   rst_n,
          rdm_chan_pwr_if.sink    in,
          rdm_pwr_tim_if.source   out,
          rdm_shadow_rd_if.client shadow,
          rdm_overflow_if.pwr     overflow
);

  localparam int unsigned CTX_ADDR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned STATE_W = PWR_W + 1;
  localparam int unsigned THR_W = 2 * PWR_W;
  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);

  typedef struct packed {
    item_hdr_t                hdr;
    logic signed [SAMP_W-1:0] i;
    logic signed [SAMP_W-1:0] q;
    logic                     present;
    logic [LEVEL_W-1:0]       level;
  } out_item_t;

  typedef enum logic [2:0] {
    MK_IDLE,
    MK_DRAIN,
    MK_REQ_DET,
    MK_REQ_FADE,
    MK_WAIT,
    MK_WRITE
  } marker_state_e;

  // PIPELINE REGISTERS
  logic                       s1_valid;
  logic                       s2_valid;
  logic                       s3_valid;
  logic                       s4_valid;
  item_hdr_t                  s1_hdr;
  item_hdr_t                  s2_hdr;
  item_hdr_t                  s3_hdr;
  item_hdr_t                  s4_hdr;
  logic signed [  SAMP_W-1:0] s1_i;
  logic signed [  SAMP_W-1:0] s1_q;
  logic signed [  SAMP_W-1:0] s2_i;
  logic signed [  SAMP_W-1:0] s2_q;
  logic signed [  SAMP_W-1:0] s3_i;
  logic signed [  SAMP_W-1:0] s3_q;
  logic signed [  SAMP_W-1:0] s4_i;
  logic signed [  SAMP_W-1:0] s4_q;
  logic signed [2*SAMP_W-1:0] s1_ii;  // I squared
  logic signed [2*SAMP_W-1:0] s1_qq;  // Q squared
  logic        [   PWR_W-1:0] s2_energy;
  logic        [   PWR_W-1:0] s3_power;
  logic                       s3_present_old;
  logic        [   PWR_W-1:0] s3_det_thr;
  logic        [   PWR_W-1:0] s3_fade_thr;
  logic        [   PWR_W-1:0] s4_power;
  logic                       s4_present;
  logic        [ LEVEL_W-1:0] s4_level;

  // CONTEXT STORES
  logic                  state_wr_en;
  logic [CTX_ADDR_W-1:0] state_wr_addr;
  logic [   STATE_W-1:0] state_wr_data;
  logic [   STATE_W-1:0] state_rd_data;
  logic                  thr_wr_en;
  logic [     THR_W-1:0] thr_wr_data;
  logic [     THR_W-1:0] thr_rd_data;
  logic                  ctx_rd_en;

  // OUTPUT QUEUE
  out_item_t                          fifo_mem    [FIFO_DEPTH];
  logic      [$clog2(FIFO_DEPTH)-1:0] fifo_rd_ptr;
  logic      [$clog2(FIFO_DEPTH)-1:0] fifo_wr_ptr;
  logic      [        FIFO_CNT_W-1:0] fifo_count;
  logic                               fifo_push;
  logic                               fifo_pop;
  out_item_t                          fifo_in;
  logic      [        FIFO_CNT_W-1:0] in_flight;

  // MARKER SEQUENCER
  marker_state_e             marker_state;
  logic          [      1:0] marker_rsp_count;
  logic          [PWR_W-1:0] marker_det_thr;
  logic          [PWR_W-1:0] marker_fade_thr;
  logic                      marker_push;

  logic out_of_reset;
  logic head_is_marker;
  logic hazard;
  logic room;
  logic take_data;
  logic take_marker;

  // INPUT ACCEPTANCE
  // No transfer is taken while the unit is in reset.
  always_ff @(posedge clk) begin
    out_of_reset <= rst_n;
  end

  assign head_is_marker = in.valid && (in.hdr.kind == KIND_APPLY);

  // Same-channel items must see the context written by the one ahead of them.
  assign hazard = (s1_valid && (s1_hdr.ch == in.hdr.ch)) ||
                  (s2_valid && (s2_hdr.ch == in.hdr.ch)) ||
                  (s3_valid && (s3_hdr.ch == in.hdr.ch)) ||
                  (s4_valid && (s4_hdr.ch == in.hdr.ch));

  assign in_flight = FIFO_CNT_W'(s1_valid) + FIFO_CNT_W'(s2_valid) +
                     FIFO_CNT_W'(s3_valid) + FIFO_CNT_W'(s4_valid);
  assign room = (fifo_count + in_flight) < FIFO_CNT_W'(FIFO_DEPTH);

  assign take_data   = out_of_reset && in.valid && !head_is_marker && !hazard && room &&
                       (marker_state == MK_IDLE);
  assign take_marker = (marker_state == MK_WRITE);
  assign in.ready = take_data || take_marker;
  assign ctx_rd_en = take_data;

  // STAGE 1: squares and context read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take_data;
    end
  end

  always_ff @(posedge clk) begin
    if (take_data) begin
      s1_hdr <= in.hdr;
      s1_i   <= in.i;
      s1_q   <= in.q;
      s1_ii  <= (2 * SAMP_W)'(in.i) * (2 * SAMP_W)'(in.i);
      s1_qq  <= (2 * SAMP_W)'(in.q) * (2 * SAMP_W)'(in.q);
    end
  end

  // STAGE 2: energy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_hdr    <= s1_hdr;
      s2_i      <= s1_i;
      s2_q      <= s1_q;
      s2_energy <= PWR_W'($unsigned(s1_ii)) + PWR_W'($unsigned(s1_qq));
    end
  end

  // STAGE 3: leaky average, context read data registered by the wrapper
  logic signed [PWR_W:0] power_step;

  always_comb begin
    power_step = $signed({1'b0, s2_energy}) - $signed({1'b0, state_rd_data[PWR_W-1:0]});
    power_step = power_step >>> RAD_K;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_hdr         <= s2_hdr;
      s3_i           <= s2_i;
      s3_q           <= s2_q;
      s3_power       <= PWR_W'($signed({1'b0, state_rd_data[PWR_W-1:0]}) + power_step);
      s3_present_old <= state_rd_data[PWR_W];
      s3_det_thr     <= thr_rd_data[THR_W-1:PWR_W];
      s3_fade_thr    <= thr_rd_data[PWR_W-1:0];
    end
  end

  // STAGE 4: thresholds with hysteresis and level exponent
  logic               present_next;
  logic [LEVEL_W-1:0] level_next;

  always_comb begin
    if (!s3_present_old) begin
      present_next = s3_power > s3_det_thr;
    end else begin
      present_next = !(s3_power < s3_fade_thr);
    end
  end

  always_comb begin
    level_next = '0;
    for (int unsigned bit_index = 0; bit_index < PWR_W; bit_index++) begin
      if (s3_power[bit_index]) begin
        level_next = LEVEL_W'(bit_index);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_hdr     <= s3_hdr;
      s4_i       <= s3_i;
      s4_q       <= s3_q;
      s4_power   <= s3_power;
      s4_present <= present_next;
      s4_level   <= level_next;
    end
  end

  // CONTEXT WRITE BACK
  always_comb begin
    state_wr_en   = s4_valid;
    state_wr_addr = CTX_ADDR_W'(s4_hdr.ch);
    state_wr_data = {s4_present, s4_power};
    if (marker_state == MK_WRITE) begin
      state_wr_en   = 1'b1;
      state_wr_addr = CTX_ADDR_W'(in.hdr.ch);
      state_wr_data = '0;
    end
  end

  assign thr_wr_en   = (marker_state == MK_WRITE);
  assign thr_wr_data = {marker_det_thr, marker_fade_thr};

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  (STATE_W),
      .OUT_REG(1'b1)
  ) u_state_ram (
      .clk    (clk),
      .wr_en  (state_wr_en),
      .wr_addr(state_wr_addr),
      .wr_data(state_wr_data),
      .rd_en  (ctx_rd_en),
      .rd_addr(CTX_ADDR_W'(in.hdr.ch)),
      .rd_data(state_rd_data)
  );

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  (THR_W),
      .OUT_REG(1'b1)
  ) u_thr_ram (
      .clk    (clk),
      .wr_en  (thr_wr_en),
      .wr_addr(CTX_ADDR_W'(in.hdr.ch)),
      .wr_data(thr_wr_data),
      .rd_en  (ctx_rd_en),
      .rd_addr(CTX_ADDR_W'(in.hdr.ch)),
      .rd_data(thr_rd_data)
  );

  // MARKER SEQUENCER
  // A marker waits for the pipeline to drain so that it clears the context
  // after every older item of its channel has written it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_state     <= MK_IDLE;
      marker_rsp_count <= '0;
    end else begin
      case (marker_state)
        MK_IDLE: begin
          if (head_is_marker) begin
            marker_state <= MK_DRAIN;
          end
        end
        MK_DRAIN: begin
          if (in_flight == '0 && fifo_count < FIFO_CNT_W'(FIFO_DEPTH)) begin
            marker_state     <= MK_REQ_DET;
            marker_rsp_count <= '0;
          end
        end
        MK_REQ_DET: begin
          if (shadow.gnt) begin
            marker_state <= MK_REQ_FADE;
          end
        end
        MK_REQ_FADE: begin
          if (shadow.gnt) begin
            marker_state <= MK_WAIT;
          end
        end
        MK_WAIT: begin
          if (marker_rsp_count == 2'd2) begin
            marker_state <= MK_WRITE;
          end
        end
        default: begin
          marker_state <= MK_IDLE;
        end
      endcase

      if (shadow.rvalid) begin
        marker_rsp_count <= marker_rsp_count + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (shadow.rvalid) begin
      if (marker_rsp_count == 2'd0) begin
        marker_det_thr <= shadow.rdata;
      end else begin
        marker_fade_thr <= shadow.rdata;
      end
    end
  end

  assign shadow.req  = (marker_state == MK_REQ_DET) || (marker_state == MK_REQ_FADE);
  assign shadow.ch   = in.hdr.ch;
  assign shadow.word = (marker_state == MK_REQ_FADE) ? 4'(SH_FADE_THR) : 4'(SH_DET_THR);

  assign marker_push = take_marker;

  // OUTPUT QUEUE
  always_comb begin
    fifo_push = s4_valid || marker_push;
    if (marker_push) begin
      fifo_in.hdr     = in.hdr;
      fifo_in.i       = '0;
      fifo_in.q       = '0;
      fifo_in.present = 1'b0;
      fifo_in.level   = '0;
    end else begin
      fifo_in.hdr     = s4_hdr;
      fifo_in.i       = s4_i;
      fifo_in.q       = s4_q;
      fifo_in.present = s4_present;
      fifo_in.level   = s4_level;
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
  assign out.i       = fifo_mem[fifo_rd_ptr].i;
  assign out.q       = fifo_mem[fifo_rd_ptr].q;
  assign out.present = fifo_mem[fifo_rd_ptr].present;
  assign out.level   = fifo_mem[fifo_rd_ptr].level;

  // Credits keep the queue from filling, so this only flags a design fault.
  assign overflow.pwr_flag = fifo_push && (fifo_count == FIFO_CNT_W'(FIFO_DEPTH)) && !fifo_pop;

endmodule

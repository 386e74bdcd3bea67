// Regeneration of a copy at 4 sps and its subtraction from the frame in one read-modify-write pass.
module rdm_ra_can_regen
  import rdm_ra_pkg::*;
  import rdm_ra_tables_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // COPY
    input  logic                        start,
    input  logic        [    POS_W-1:0] tau,
    input  logic        [SYM_CNT_W-1:0] burst_len,
    input  logic        [  FS_ADDR_W:0] frame_len,
    input  logic        [    POS_W-1:0] rho,        // zero phase of the rotation, 1/64 symbol
    input  logic signed [   FREQ_W-1:0] freq,
    output logic                        done,
    output logic        [FS_ADDR_W-1:0] span_lo,
    output logic        [FS_ADDR_W-1:0] span_hi,

    // WEIGHTS
    input  logic                     c_valid,
    output logic                     c_ready,
    input  logic signed [GAIN_W-1:0] c_re,
    input  logic signed [GAIN_W-1:0] c_im,

    // FRAME STORE
    output logic                 rd_en,
    output logic [FS_ADDR_W-1:0] rd_addr,
    input  logic [FS_WORD_W-1:0] rd_data,
    output logic                 wr_en,
    output logic [FS_ADDR_W-1:0] wr_addr,
    output logic [FS_WORD_W-1:0] wr_data,
    output logic                 sat_event
);

  localparam int unsigned WIDE_W = POS_W + 3;  // signed sample arithmetic
  localparam int unsigned K_W = SYM_CNT_W + 2;  // signed symbol index
  localparam int unsigned PROD_W = GAIN_W + TABLE_W;
  localparam int unsigned GROUP_W = PROD_W + 2;
  localparam int unsigned SCALED_W = ROT_W + 16;
  localparam int unsigned ROT_LOW_W = ROT_W / 2;  // unsigned low part of a rotated rail
  localparam int unsigned SCALED_LOW_W = ROT_LOW_W + 15;
  localparam int unsigned SCALED_HIGH_W = ROT_W - ROT_LOW_W + 16;
  localparam int unsigned WAVE_W = SCALED_W - 21;
  localparam int unsigned DIFF_W = WAVE_W + 1;
  localparam int unsigned WRITE_STAGE = 22;  // delay stage whose address is written
  localparam int unsigned READ_STAGE = WRITE_STAGE - FS_RD_LAT - 1;  // read data is registered
  localparam int unsigned DELAY = WRITE_STAGE + 1;
  localparam int unsigned GROUPS = 3;
  localparam int unsigned TAP_LOW_W = 8;
  localparam int unsigned HALF_SPAN = 256;  // four symbols, 1/64 symbol

  typedef enum logic [2:0] {
    RG_IDLE,
    RG_SPAN,
    RG_PHASE,
    RG_LOAD,
    RG_RUN,
    RG_DRAIN
  } regen_state_e;

  regen_state_e                 state;
  logic signed  [   WIDE_W-1:0] lo_raw;
  logic signed  [   WIDE_W-1:0] hi_raw;
  logic         [FS_ADDR_W-1:0] sample;
  logic         [          5:0] ph;
  logic signed  [      K_W-1:0] k_max;
  logic signed  [      K_W-1:0] fill_k;
  logic         [          5:0] coef_index;  // 9·q + d
  logic         [          1:0] coef_q;
  logic         [          3:0] coef_d;
  logic         [          3:0] ph_low;
  logic signed  [  TABLE_W-1:0] coef                                 [PHASES] [TAPS];
  logic signed  [   GAIN_W-1:0] win_re                               [  TAPS];
  logic signed  [   GAIN_W-1:0] win_im                               [  TAPS];
  logic         [   TURN_W-1:0] phase;
  logic                         coef_done;
  logic                         fill_done;
  logic                         shift_after;
  logic                         source_ready;
  logic                         need_c;
  logic                         issue;
  logic                         last_sample;
  logic         [   WIDE_W-1:0] first_offset;
  logic         [PULSE_IDX_W:0] pulse_index;
  logic         [   TURN_W-1:0] relative;  // 16·n - rho modulo 2^22
  logic         [    POS_W-1:0] rho_q;
  logic signed  [   FREQ_W-1:0] freq_q;

  assign lo_raw = ($signed(WIDE_W'(tau)) - $signed(WIDE_W'(HALF_SPAN - 15))) >>> 4;
  assign hi_raw = (WIDE_W'(tau) + (WIDE_W'(burst_len) - WIDE_W'(1)) * WIDE_W'(64) + WIDE_W'(256)) >>> 4;
  assign relative = (TURN_W'(span_lo) << 4) - TURN_W'(rho_q);
  assign first_offset = (WIDE_W'(span_lo) << 4) - WIDE_W'(tau) + WIDE_W'(256);

  // The parent holds the frequency and the zero phase through a whole copy, so they are taken
  // through flops of their own and the phase multiplier starts from registers.
  always_ff @(posedge clk) begin
    rho_q  <= rho;
    freq_q <= freq;
  end

  // SCHEDULE
  assign need_c = k_max + K_W'(1) < K_W'(burst_len);
  assign shift_after = ph[5:4] == 2'd3;
  assign source_ready = !shift_after || !need_c || c_valid;
  assign last_sample = sample == span_hi;
  assign issue = state == RG_RUN && source_ready;
  assign c_ready = (state == RG_LOAD && !fill_done && !fill_k[K_W-1]) ||
      (issue && shift_after && need_c && !last_sample);
  assign pulse_index = (PULSE_IDX_W + 1)'(ph_low) + (PULSE_IDX_W + 1)'(coef_q) * 11'd16 +
      (PULSE_IDX_W + 1)'(coef_d) * 11'd64;

  logic drain_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= RG_IDLE;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        RG_IDLE:  if (start) state <= RG_SPAN;
        RG_SPAN:  state <= RG_PHASE;
        RG_PHASE: state <= RG_LOAD;
        RG_LOAD:  if (coef_done && fill_done) state <= RG_RUN;
        RG_RUN:   if (issue && last_sample) state <= RG_DRAIN;
        default: begin
          if (drain_empty) begin
            state <= RG_IDLE;
            done  <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      RG_SPAN: begin
        span_lo <= lo_raw < 0 ? '0 : FS_ADDR_W'(lo_raw);
        span_hi <= hi_raw >= WIDE_W'(frame_len) ? FS_ADDR_W'(frame_len - 1'b1) : FS_ADDR_W'(hi_raw);
      end
      RG_PHASE: begin
        sample     <= span_lo;
        ph         <= first_offset[5:0];
        ph_low     <= first_offset[3:0];
        k_max      <= K_W'(first_offset >> 6);
        fill_k     <= K_W'(first_offset >> 6) - K_W'(TAPS - 1);
        coef_index <= '0;
        coef_q     <= '0;
        coef_d     <= '0;
        coef_done  <= 1'b0;
        fill_done  <= 1'b0;
        phase      <= TURN_W'(freq_q) * TURN_W'(relative);
      end
      RG_LOAD: begin
        if (!coef_done) begin
          coef[coef_q][coef_d] <= (pulse_index < 11'(PULSE_LEN)) ? PULSE[pulse_index[PULSE_IDX_W-1:0]] : '0;
          coef_index <= coef_index + 6'd1;
          if (coef_d == 4'(TAPS - 1)) begin
            coef_d <= '0;
            coef_q <= coef_q + 2'd1;
          end else begin
            coef_d <= coef_d + 4'd1;
          end
          if (coef_index == 6'(PHASES * TAPS - 1)) coef_done <= 1'b1;
        end
        if (!fill_done && (fill_k[K_W-1] || c_valid)) begin
          for (int d = TAPS - 1; d > 0; d--) begin
            win_re[d] <= win_re[d-1];
            win_im[d] <= win_im[d-1];
          end
          win_re[0] <= fill_k[K_W-1] ? '0 : c_re;
          win_im[0] <= fill_k[K_W-1] ? '0 : c_im;
          fill_k    <= fill_k + K_W'(1);
          if (fill_k == k_max) fill_done <= 1'b1;
        end
      end
      RG_RUN: begin
        if (issue) begin
          sample <= sample + FS_ADDR_W'(1);
          ph     <= ph + 6'd16;
          phase  <= phase + (TURN_W'(freq_q) << 4);
          if (shift_after && !last_sample) begin
            for (int d = TAPS - 1; d > 0; d--) begin
              win_re[d] <= win_re[d-1];
              win_im[d] <= win_im[d-1];
            end
            win_re[0] <= need_c ? c_re : '0;
            win_im[0] <= need_c ? c_im : '0;
            k_max     <= k_max + K_W'(1);
          end
        end
      end
      default: ;
    endcase
  end

  // PULSE PRODUCTS
  logic signed [ PROD_W-1:0] prod_low_re  [TAPS];
  logic signed [ PROD_W-1:0] prod_low_im  [TAPS];
  logic signed [ PROD_W-1:0] prod_high_re [TAPS];
  logic signed [ PROD_W-1:0] prod_high_im [TAPS];
  logic        [ TURN_W-1:0] m1_phase;
  logic        [        1:0] quarter_next;
  logic signed [TABLE_W-1:0] tap          [TAPS];

  // The pulse row for the next cycle is picked a cycle early, so that the multipliers start from
  // a register. The table only changes in RG_LOAD, which ends a cycle after its last write.
  always_comb begin
    quarter_next = ph[5:4];
    if (issue) quarter_next = ph[5:4] + 2'd1;
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < TAPS; d++) tap[d] <= coef[quarter_next][d];
  end

  // Each product is taken in two halves of the tap, which the sums put together, for timing.
  always_ff @(posedge clk) begin
    for (int d = 0; d < TAPS; d++) begin
      prod_low_re[d]  <= PROD_W'(win_re[d]) * $signed(PROD_W'({1'b0, tap[d][TAP_LOW_W-1:0]}));
      prod_low_im[d]  <= PROD_W'(win_im[d]) * $signed(PROD_W'({1'b0, tap[d][TAP_LOW_W-1:0]}));
      prod_high_re[d] <= PROD_W'(win_re[d]) * PROD_W'($signed(tap[d][TABLE_W-1:TAP_LOW_W]));
      prod_high_im[d] <= PROD_W'(win_im[d]) * PROD_W'($signed(tap[d][TABLE_W-1:TAP_LOW_W]));
    end
    m1_phase <= phase;
  end

  // SUMS
  logic signed [    GROUP_W-1:0] group_low_re [GROUPS];
  logic signed [    GROUP_W-1:0] group_low_im [GROUPS];
  logic signed [    GROUP_W-1:0] group_high_re[GROUPS];
  logic signed [    GROUP_W-1:0] group_high_im[GROUPS];
  logic signed [REGEN_SUM_W-1:0] sum_re;
  logic signed [REGEN_SUM_W-1:0] sum_im;
  logic signed [      ROT_W-1:0] x0_re;
  logic signed [      ROT_W-1:0] x0_im;
  logic        [     TURN_W-1:0] m2_phase;
  logic        [     TURN_W-1:0] m3_phase;
  logic        [     TURN_W-1:0] m4_phase;

  always_ff @(posedge clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_low_re[g]  <= GROUP_W'(prod_low_re[3*g]) + GROUP_W'(prod_low_re[3*g+1]) +
          GROUP_W'(prod_low_re[3*g+2]);
      group_low_im[g]  <= GROUP_W'(prod_low_im[3*g]) + GROUP_W'(prod_low_im[3*g+1]) +
          GROUP_W'(prod_low_im[3*g+2]);
      group_high_re[g] <= GROUP_W'(prod_high_re[3*g]) + GROUP_W'(prod_high_re[3*g+1]) +
          GROUP_W'(prod_high_re[3*g+2]);
      group_high_im[g] <= GROUP_W'(prod_high_im[3*g]) + GROUP_W'(prod_high_im[3*g+1]) +
          GROUP_W'(prod_high_im[3*g+2]);
    end
    sum_re   <= ((REGEN_SUM_W'(group_high_re[0]) + REGEN_SUM_W'(group_high_re[1]) +
                  REGEN_SUM_W'(group_high_re[2])) <<< TAP_LOW_W) + REGEN_SUM_W'(group_low_re[0]) +
        REGEN_SUM_W'(group_low_re[1]) + REGEN_SUM_W'(group_low_re[2]);
    sum_im   <= ((REGEN_SUM_W'(group_high_im[0]) + REGEN_SUM_W'(group_high_im[1]) +
                  REGEN_SUM_W'(group_high_im[2])) <<< TAP_LOW_W) + REGEN_SUM_W'(group_low_im[0]) +
        REGEN_SUM_W'(group_low_im[1]) + REGEN_SUM_W'(group_low_im[2]);
    x0_re <= ROT_W'((sum_re + REGEN_SUM_W'(1 << 14)) >>> 15);
    x0_im <= ROT_W'((sum_im + REGEN_SUM_W'(1 << 14)) >>> 15);
    m2_phase <= m1_phase;
    m3_phase <= m2_phase;
    m4_phase <= m3_phase;
  end

  // ROTATION BY THE OFFSET
  logic signed [        ROT_W-1:0] rot_re;
  logic signed [        ROT_W-1:0] rot_im;
  logic        [ SCALED_LOW_W-1:0] scaled_low_re;
  logic        [ SCALED_LOW_W-1:0] scaled_low_im;
  logic signed [SCALED_HIGH_W-1:0] scaled_high_re;
  logic signed [SCALED_HIGH_W-1:0] scaled_high_im;
  logic signed [       WAVE_W-1:0] wave_re;
  logic signed [       WAVE_W-1:0] wave_im;

  rdm_ra_can_rot u_rot (
      .clk  (clk),
      .x_in (x0_re),
      .y_in (x0_im),
      .phase(m4_phase),
      .x_out(rot_re),
      .y_out(rot_im)
  );

  // The gain of the CORDIC is taken out in two parts of each rail, which the rounding puts
  // together, for timing.
  always_ff @(posedge clk) begin
    scaled_low_re <= SCALED_LOW_W'(rot_re[ROT_LOW_W-1:0]) * SCALED_LOW_W'(CORDIC_INV);
    scaled_low_im <= SCALED_LOW_W'(rot_im[ROT_LOW_W-1:0]) * SCALED_LOW_W'(CORDIC_INV);
    scaled_high_re <= SCALED_HIGH_W'($signed(
        rot_re[ROT_W-1:ROT_LOW_W]
    )) * $signed(
        SCALED_HIGH_W'(CORDIC_INV)
    );
    scaled_high_im <= SCALED_HIGH_W'($signed(
        rot_im[ROT_W-1:ROT_LOW_W]
    )) * $signed(
        SCALED_HIGH_W'(CORDIC_INV)
    );
    wave_re <= WAVE_W'(((SCALED_W'(scaled_high_re) <<< ROT_LOW_W) + SCALED_W'($signed(
        {1'b0, scaled_low_re}
    )) + SCALED_W'(1 << (20 + M_FRAC))) >>> (21 + M_FRAC));
    wave_im <= WAVE_W'(((SCALED_W'(scaled_high_im) <<< ROT_LOW_W) + SCALED_W'($signed(
        {1'b0, scaled_low_im}
    )) + SCALED_W'(1 << (20 + M_FRAC))) >>> (21 + M_FRAC));
  end

  // SAMPLE DELAY
  logic                 delay_valid[DELAY];
  logic [FS_ADDR_W-1:0] delay_addr [DELAY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < DELAY; i++) delay_valid[i] <= 1'b0;
    end else begin
      delay_valid[0] <= issue;
      for (int i = 1; i < DELAY; i++) delay_valid[i] <= delay_valid[i-1];
    end
  end

  always_ff @(posedge clk) begin
    delay_addr[0] <= sample;
    for (int i = 1; i < DELAY; i++) delay_addr[i] <= delay_addr[i-1];
  end

  always_comb begin
    drain_empty = !wr_en;
    for (int i = 0; i < DELAY; i++) if (delay_valid[i]) drain_empty = 1'b0;
  end

  assign rd_en   = delay_valid[READ_STAGE];
  assign rd_addr = delay_addr[READ_STAGE];

  // SUBTRACTION
  logic        [FS_WORD_W-1:0] stored;  // read data, registered
  logic signed [   DIFF_W-1:0] diff_re;
  logic signed [   DIFF_W-1:0] diff_im;
  logic                        clip_re;
  logic                        clip_im;
  logic signed [     FS_W-1:0] stored_re;
  logic signed [     FS_W-1:0] stored_im;

  always_ff @(posedge clk) stored <= rd_data;

  assign stored_re = stored[FS_W-1:0];
  assign stored_im = stored[FS_WORD_W-1:FS_W];
  assign diff_re = DIFF_W'(stored_re) - DIFF_W'(wave_re);
  assign diff_im = DIFF_W'(stored_im) - DIFF_W'(wave_im);
  assign clip_re = diff_re > DIFF_W'((1 << (FS_W - 1)) - 1) || diff_re < -DIFF_W'(1 << (FS_W - 1));
  assign clip_im = diff_im > DIFF_W'((1 << (FS_W - 1)) - 1) || diff_im < -DIFF_W'(1 << (FS_W - 1));

  function automatic logic [FS_W-1:0] clamp(logic signed [DIFF_W-1:0] value, logic clipped);
    if (!clipped) return FS_W'(value);
    return value[DIFF_W-1] ? FS_W'(1 << (FS_W - 1)) : FS_W'((1 << (FS_W - 1)) - 1);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_en     <= 1'b0;
      sat_event <= 1'b0;
    end else begin
      wr_en     <= delay_valid[WRITE_STAGE];
      sat_event <= delay_valid[WRITE_STAGE] && (clip_re || clip_im);
    end
  end

  always_ff @(posedge clk) begin
    wr_addr <= delay_addr[WRITE_STAGE];
    wr_data <= {clamp(diff_im, clip_im), clamp(diff_re, clip_re)};
  end

endmodule

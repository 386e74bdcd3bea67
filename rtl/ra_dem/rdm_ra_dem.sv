// Burst demodulator: soft symbols of one candidate into the burst deinterleaver.
module rdm_ra_dem
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          rdm_ra_dem_if.dem     cmd,
          rdm_ra_fs_if.user     fs,
          rdm_frm_dec_if.source dec,
          rdm_dil_rd_if.owner   dil
);

  localparam int unsigned FE_W = 16;
  localparam int unsigned SYM_W = 8;
  localparam int unsigned PROD_W = 2 * FE_W;
  localparam int unsigned BYTE = 8;  // low part of the second factor
  localparam int unsigned PART_W = FE_W + BYTE + 1;
  localparam int unsigned DIFF_W = 2 * FE_W;  // both products together stay below 2^31
  localparam int unsigned ENERGY_W = 35;
  localparam int unsigned ENERGY_SYMS = 16;  // sync symbols in the energy
  localparam int unsigned SCALE_BITS = 9;  // bitlen(E) - 9 puts a nominal product at 16 to 32
  localparam int unsigned ENERGY_BITS_W = 6;
  localparam int unsigned SCALE_W = 5;
  localparam int unsigned ROUND_W = DIFF_W + 1;
  localparam int unsigned D1_W = 13;
  localparam int unsigned HALF_W = 1;
  localparam int unsigned DIL_ADDR_W = HALF_W + 8;
  localparam int unsigned DIL_WORDS = 1 << DIL_ADDR_W;

  typedef enum logic [2:0] {
    DEM_IDLE  = 3'd0,
    DEM_OPEN  = 3'd1,
    DEM_RUN   = 3'd2,
    DEM_BLOCK = 3'd3,
    DEM_CLOSE = 3'd4
  } dem_state_e;

  // COMMAND
  dem_state_e                      state;
  logic        [        CAR_W-1:0] car;
  logic        [        POS_W-1:0] pos;
  logic signed [       FREQ_W-1:0] freq;
  logic        [RA_SYNC_LEN_W-1:0] sync_len;
  logic        [              4:0] rows;
  logic        [              4:0] cols;
  logic        [        SYM_W-1:0] burst_len;
  logic                            half;
  logic                            block_written;
  logic                            front_finished;
  logic                            accept;

  assign cmd.ready = (state == DEM_IDLE);
  assign accept    = cmd.valid && cmd.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      car       <= cmd.car;
      pos       <= cmd.cand.pos;
      freq      <= cmd.cand.freq;
      sync_len  <= cmd.cfg.sync_len;
      rows      <= cmd.cfg.rows;
      cols      <= cmd.cfg.cols;
      burst_len <= SYM_W'(cmd.cfg.sync_len) + SYM_W'(cmd.cfg.rows) * SYM_W'(cmd.cfg.cols);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= DEM_IDLE;
      half     <= 1'b0;
      cmd.done <= 1'b0;
    end else begin
      cmd.done <= 1'b0;
      unique case (state)
        DEM_IDLE: begin
          if (accept) begin
            state <= DEM_OPEN;
          end
        end
        DEM_OPEN: begin
          if (dec.ready) begin
            state <= DEM_RUN;
          end
        end
        DEM_RUN: begin
          if (block_written && front_finished) begin
            state <= DEM_BLOCK;
          end
        end
        DEM_BLOCK: begin
          if (dec.ready) begin
            state <= DEM_CLOSE;
            half  <= !half;
          end
        end
        default: begin
          if (dec.ready) begin
            state    <= DEM_IDLE;
            cmd.done <= 1'b1;
          end
        end
      endcase
    end
  end

  // DECODER JOBS
  assign dec.valid = (state == DEM_OPEN) || (state == DEM_BLOCK) || (state == DEM_CLOSE);
  assign dec.hdr   = '{ch: CH_W'(car), kind: KIND_DATA, flush: 1'b0, stamp: '0};
  assign dec.half  = half;
  assign dec.rows  = rows;
  assign dec.cols  = cols;
  assign dec.cause = END_NORMAL;

  always_comb begin
    unique case (state)
      DEM_OPEN:  dec.job = JOB_OPEN;
      DEM_BLOCK: dec.job = JOB_BLOCK;
      default:   dec.job = JOB_CLOSE;
    endcase
  end

  // FRONT END
  logic                    front_req_valid;
  logic                    front_req_ready;
  logic                    front_valid;
  logic        [SYM_W-1:0] front_index;
  logic signed [ FE_W-1:0] front_i;
  logic signed [ FE_W-1:0] front_q;
  logic                    front_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_finished <= 1'b0;
    end else if (accept) begin
      front_finished <= 1'b0;
    end else if (front_done) begin
      front_finished <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_req_valid <= 1'b0;
    end else if (accept) begin
      front_req_valid <= 1'b1;
    end else if (front_req_ready) begin
      front_req_valid <= 1'b0;
    end
  end

  rdm_ra_front u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (front_req_valid),
      .req_ready (front_req_ready),
      .req_pos   (pos),
      .req_freq  (freq),
      .req_first ('0),
      .req_count (burst_len),
      .fs_rd_en  (fs.rd_en),
      .fs_rd_addr(fs.rd_addr),
      .fs_rd_data(fs.rd_data),
      .out_valid (front_valid),
      .out_index (front_index),
      .out_i     (front_i),
      .out_q     (front_q),
      .done      (front_done)
  );

  assign fs.wr_en   = 1'b0;
  assign fs.wr_addr = '0;
  assign fs.wr_data = '0;

  // DIFFERENTIAL PRODUCTS AND ENERGY
  // A symbol comes every 4 cycles, so two multipliers take its six products in three steps. The
  // operands are registered a step ahead, because the step select in front of the multipliers
  // missed the clock. Each multiplier takes two stages, the first factor times the upper and the
  // lower byte of the second and then their sum, because a 16 x 16 multiplier does not fit one
  // cycle either.
  function automatic logic signed [PART_W-1:0] part_high(logic signed [FE_W-1:0] a,
                                                         logic signed [FE_W-BYTE-1:0] b_high);
    logic signed [PART_W-1:0] wide_a;
    logic signed [PART_W-1:0] wide_b;
    wide_a = PART_W'(a);
    wide_b = PART_W'(b_high);
    return wide_a * wide_b;
  endfunction

  function automatic logic signed [PART_W-1:0] part_low(logic signed [FE_W-1:0] a,
                                                        logic [BYTE-1:0] b_low);
    logic signed [PART_W-1:0] wide_a;
    logic signed [PART_W-1:0] wide_b;
    wide_a = PART_W'(a);
    wide_b = $signed(PART_W'(b_low));
    return wide_a * wide_b;
  endfunction

  logic signed [    FE_W-1:0] cur_i;
  logic signed [    FE_W-1:0] cur_q;
  logic signed [    FE_W-1:0] prev_i;
  logic signed [    FE_W-1:0] prev_q;
  logic        [         6:0] step;  // one-hot, steps 0 to 6 of the symbol
  logic                       payload;
  logic                       in_energy;
  logic                       payload_late;  // the symbol's flags once the next one arrives
  logic                       in_energy_late;
  logic signed [    FE_W-1:0] left_a;
  logic signed [    FE_W-1:0] right_a;
  logic signed [    FE_W-1:0] left_b;
  logic signed [    FE_W-1:0] right_b;
  logic signed [  PART_W-1:0] high_a;
  logic signed [  PART_W-1:0] low_a;
  logic signed [  PART_W-1:0] high_b;
  logic signed [  PART_W-1:0] low_b;
  logic signed [  PROD_W-1:0] prod_a;
  logic signed [  PROD_W-1:0] prod_b;
  logic signed [  DIFF_W-1:0] diff_i;
  logic signed [  DIFF_W-1:0] diff_q;
  logic        [  DIFF_W-1:0] power;  // the two squares of the symbol
  logic        [ENERGY_W-1:0] energy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else begin
      step <= {step[5:0], front_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (front_valid) begin
      cur_i     <= front_i;
      cur_q     <= front_q;
      prev_i    <= cur_i;
      prev_q    <= cur_q;
      payload   <= (front_index >= SYM_W'(sync_len));
      in_energy <= (front_index < SYM_W'(ENERGY_SYMS));
    end
    if (step[3]) begin
      payload_late   <= payload;
      in_energy_late <= in_energy;
    end
  end

  always_ff @(posedge clk) begin
    if (step[0]) begin
      left_a  <= cur_i;
      right_a <= prev_i;
      left_b  <= cur_q;
      right_b <= prev_q;
    end else if (step[1]) begin
      left_a  <= cur_q;
      right_a <= prev_i;
      left_b  <= cur_i;
      right_b <= prev_q;
    end else if (step[2]) begin
      left_a  <= cur_i;
      right_a <= cur_i;
      left_b  <= cur_q;
      right_b <= cur_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step[1] || step[2] || step[3]) begin
      high_a <= part_high(left_a, right_a[FE_W-1:BYTE]);
      low_a  <= part_low(left_a, right_a[BYTE-1:0]);
      high_b <= part_high(left_b, right_b[FE_W-1:BYTE]);
      low_b  <= part_low(left_b, right_b[BYTE-1:0]);
    end
    if (step[2] || step[3] || step[4]) begin
      prod_a <= (PROD_W'(high_a) <<< BYTE) + PROD_W'(low_a);
      prod_b <= (PROD_W'(high_b) <<< BYTE) + PROD_W'(low_b);
    end
  end

  always_ff @(posedge clk) begin
    if (step[3]) begin
      diff_i <= prod_a + prod_b;
    end
    if (step[4]) begin
      diff_q <= prod_a - prod_b;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      energy <= '0;
    end else if (step[6] && in_energy_late) begin
      energy <= energy + ENERGY_W'(power);
    end
  end

  // The squares are summed a step ahead of the energy, because a three-input sum of its width
  // barely fits the cycle.
  always_ff @(posedge clk) begin
    if (step[5]) begin
      power <= DIFF_W'(unsigned'(prod_a)) + DIFF_W'(unsigned'(prod_b));
    end
  end

  // SCALE
  logic [ENERGY_BITS_W-1:0] energy_bits;
  logic [SCALE_W-1:0] scale;

  always_comb begin
    energy_bits = '0;
    for (int unsigned bit_index = 0; bit_index < ENERGY_W; bit_index++) begin
      if (energy[bit_index]) begin
        energy_bits = ENERGY_BITS_W'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    scale <= (energy_bits > ENERGY_BITS_W'(SCALE_BITS)) ?
        SCALE_W'(energy_bits - ENERGY_BITS_W'(SCALE_BITS)) : '0;
  end

  // NORMALIZATION AND LIMIT
  logic signed [ROUND_W-1:0] round_i;
  logic signed [ROUND_W-1:0] round_q;
  logic signed [ROUND_W-1:0] round_add;
  logic signed [ROUND_W-1:0] shift_i;
  logic signed [ROUND_W-1:0] shift_q;
  logic signed [   D1_W-1:0] d1_i;
  logic signed [   D1_W-1:0] d1_q;
  logic        [        3:0] norm;  // one-hot: rounded, saturated, shift found, soft ready
  logic signed [ SOFT_W-1:0] soft_i;
  logic signed [ SOFT_W-1:0] soft_q;

  function automatic logic signed [D1_W-1:0] saturate(logic signed [ROUND_W-1:0] value);
    if (value > ROUND_W'((1 << (D1_W - 1)) - 1)) begin
      return D1_W'((1 << (D1_W - 1)) - 1);
    end
    if (value < -ROUND_W'(1 << (D1_W - 1))) begin
      return D1_W'(-(1 << (D1_W - 1)));
    end
    return D1_W'(value);
  endfunction

  always_ff @(posedge clk) begin
    round_add <= (scale == '0) ? '0 : ROUND_W'(1) <<< (scale - SCALE_W'(1));
  end

  assign shift_i = round_i >>> scale;
  assign shift_q = round_q >>> scale;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm <= '0;
    end else begin
      norm <= {norm[2:0], step[5] && payload_late};
    end
  end

  always_ff @(posedge clk) begin
    if (step[5]) begin
      round_i <= ROUND_W'(diff_i) + round_add;
      round_q <= ROUND_W'(diff_q) + round_add;
    end
    if (norm[0]) begin
      d1_i <= saturate(shift_i);
      d1_q <= saturate(shift_q);
    end
  end

  rdm_ddet_limit #(
      .D2_W(D1_W)
  ) u_limit (
      .clk   (clk),
      .find  (norm[1]),
      .apply (norm[2]),
      .d2_i  (d1_i),
      .d2_q  (d1_q),
      .soft_i(soft_i),
      .soft_q(soft_q)
  );

  // DEINTERLEAVER WRITE
  logic                  dil_we;
  logic [DIL_ADDR_W-1:0] dil_wr_addr;
  logic [     DIL_W-1:0] dil_wdata;
  logic [           3:0] row;
  logic [           3:0] col;
  logic                  last_row;
  logic                  last_col;

  assign dil_we      = norm[3];
  assign dil_wr_addr = {half, row, col};
  assign last_row    = (row == 4'(rows - 5'd1));
  assign last_col    = (col == 4'(cols - 5'd1));

  always_comb begin
    dil_wdata = '0;
    dil_wdata[DIL_I_LSB+:SOFT_W] = soft_i;
    dil_wdata[DIL_Q_LSB+:SOFT_W] = soft_q;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      row <= '0;
      col <= '0;
    end else if (dil_we) begin
      row <= last_row ? '0 : row + 4'd1;
      col <= last_row ? col + 4'd1 : col;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_written <= 1'b0;
    end else if (accept) begin
      block_written <= 1'b0;
    end else if (dil_we && last_row && last_col) begin
      block_written <= 1'b1;
    end
  end

  rdm_ram_2p #(
      .DEPTH  (DIL_WORDS),
      .WIDTH  (DIL_W),
      .OUT_REG(1'b1)
  ) u_dil (
      .clk    (clk),
      .wr_en  (dil_we),
      .wr_addr(dil_wr_addr),
      .wr_data(dil_wdata),
      .rd_en  (dil.en),
      .rd_addr({dil.half, dil.row, dil.col}),
      .rd_data(dil.data)
  );

endmodule

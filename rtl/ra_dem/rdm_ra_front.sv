// Burst front end: de-rotation, matched filter and cubic interpolation to the symbols m_k.
module rdm_ra_front
  import rdm_pkg::IN_W;
  import rdm_pkg::MIX_W;
  import rdm_ra_pkg::*;
  import rdm_ra_tables_pkg::*;
#(
    localparam int unsigned FE_W  = 16,  // m_k, each rail
    localparam int unsigned SYM_W = 8    // symbol index and count
) (
    input logic clk,
    input logic rst_n,

    // REQUEST
    input  logic                     req_valid,
    output logic                     req_ready,
    input  logic        [ POS_W-1:0] req_pos,    // symbol 0 peak, 1/64 symbol from the frame start
    input  logic signed [FREQ_W-1:0] req_freq,   // 2^-16 cycle a symbol
    input  logic        [ SYM_W-1:0] req_first,  // k0
    input  logic        [ SYM_W-1:0] req_count,  // K, 1 or more

    // FRAME STORE READS
    output logic                         fs_rd_en,
    output logic signed [FS_SADDR_W-1:0] fs_rd_addr,
    input  logic        [ FS_WORD_W-1:0] fs_rd_data,

    // SYMBOLS
    output logic                    out_valid,
    output logic        [SYM_W-1:0] out_index,  // k
    output logic signed [ FE_W-1:0] out_i,
    output logic signed [ FE_W-1:0] out_q,
    output logic                    done        // one cycle after the last symbol
);

  localparam int unsigned MU_W = 4;  // 1/16 sample
  localparam int unsigned PHASE_W = 22;  // 2^-22 turn
  localparam int unsigned THETA_W = 18;  // rotator angle
  localparam int unsigned OFFSET_SYM_W = 16;  // 64·k0 - 272 - mu
  localparam int unsigned READ_W = 11;  // 4·K + 32 reads
  localparam int unsigned FILL = 32;  // samples before the first filter output
  localparam int unsigned LEAD = 17;  // samples read ahead of the first symbol
  localparam int unsigned R_W = 16;  // rotated sample
  localparam int unsigned PAIR_W = R_W + 1;
  localparam int unsigned MF_ACC_W = 32;
  localparam int unsigned MF_GROUPS = 5;
  localparam int unsigned Y_W = 17;
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned INT_ACC_W = 32;
  localparam int unsigned INT_SHIFT = 14;
  localparam int unsigned SIDE_W = 4;  // produce, window phase, last

  typedef enum logic [1:0] {
    FE_IDLE  = 2'd0,
    FE_SETUP = 2'd1,
    FE_READ  = 2'd2,
    FE_DRAIN = 2'd3
  } fe_state_e;

  typedef struct packed {
    logic       produce;  // sample completes a filter output
    logic [1:0] phase;    // point of the output within its symbol
    logic       last;
  } side_t;

  // INTERPOLATION WEIGHTS
  // Cubic Lagrange weights at mu/16, exact at 2^-14, times round(2^15/K) of the rotator.
  function automatic logic [4*WEIGHT_W-1:0] weights(logic [MU_W-1:0] mu);
    case (mu)
      4'd0:    return {16'sd0, 16'sd0, 16'sd9949, 16'sd0};
      4'd1:    return {-16'sd103, 16'sd640, 16'sd9600, -16'sd188};
      4'd2:    return {-16'sd204, 16'sd1312, 16'sd9181, -16'sd340};
      4'd3:    return {-16'sd300, 16'sd2008, 16'sd8699, -16'sd458};
      4'd4:    return {-16'sd389, 16'sd2720, 16'sd8161, -16'sd544};
      4'd5:    return {-16'sd468, 16'sd3443, 16'sd7575, -16'sd601};
      4'd6:    return {-16'sd534, 16'sd4168, 16'sd6947, -16'sd632};
      4'd7:    return {-16'sd587, 16'sd4888, 16'sd6285, -16'sd638};
      4'd8:    return {-16'sd622, 16'sd5596, 16'sd5596, -16'sd622};
      4'd9:    return {-16'sd638, 16'sd6285, 16'sd4888, -16'sd587};
      4'd10:   return {-16'sd632, 16'sd6947, 16'sd4168, -16'sd534};
      4'd11:   return {-16'sd601, 16'sd7575, 16'sd3443, -16'sd468};
      4'd12:   return {-16'sd544, 16'sd8161, 16'sd2720, -16'sd389};
      4'd13:   return {-16'sd458, 16'sd8699, 16'sd2008, -16'sd300};
      4'd14:   return {-16'sd340, 16'sd9181, 16'sd1312, -16'sd204};
      default: return {-16'sd188, 16'sd9600, 16'sd640, -16'sd103};
    endcase
  endfunction

  // REQUEST
  fe_state_e                    state;
  logic        [     POS_W-1:0] pos;
  logic signed [    FREQ_W-1:0] freq;
  logic        [     SYM_W-1:0] first;
  logic        [     SYM_W-1:0] count;
  logic        [4*WEIGHT_W-1:0] weight_row;
  logic                         read_done;
  logic                         last_symbol;

  assign req_ready = (state == FE_IDLE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FE_IDLE;
    end else begin
      unique case (state)
        FE_IDLE: begin
          if (req_valid) begin
            state <= FE_SETUP;
          end
        end
        FE_SETUP: state <= FE_READ;
        FE_READ: begin
          if (read_done) begin
            state <= FE_DRAIN;
          end
        end
        default: begin
          if (last_symbol) begin
            state <= FE_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (req_valid && req_ready) begin
      pos        <= req_pos;
      freq       <= req_freq;
      first      <= req_first;
      count      <= req_count;
      weight_row <= weights(req_pos[MU_W-1:0]);
    end
  end

  // READ ADDRESS AND PHASE
  // The phase of the first sample takes the one multiply of the request, in the set-up cycle.
  logic signed [OFFSET_SYM_W-1:0] first_offset;
  logic        [     PHASE_W-1:0] first_phase;
  logic        [      READ_W-1:0] read_index;
  logic        [      READ_W-1:0] read_last;
  logic        [     PHASE_W-1:0] phase;
  logic        [     PHASE_W-1:0] phase_step;
  side_t                          read_side;

  assign first_offset = $signed(
      {2'b00, first, 6'b000000}
  ) - OFFSET_SYM_W'(LEAD * 16) - $signed(
      {{(OFFSET_SYM_W - MU_W) {1'b0}}, pos[MU_W-1:0]}
  );
  assign first_phase = PHASE_W'(freq) * PHASE_W'(first_offset);
  assign phase_step = PHASE_W'($signed({freq, 4'b0000}));
  assign read_done = (read_index == read_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fs_rd_en <= 1'b0;
    end else begin
      fs_rd_en <= (state == FE_SETUP) || (state == FE_READ && !read_done);
    end
  end

  always_ff @(posedge clk) begin
    if (state == FE_SETUP) begin
      fs_rd_addr <= $signed(
          {1'b0, pos[POS_W-1:MU_W]}
      ) + $signed(
          {5'b00000, first, 2'b00}
      ) - FS_SADDR_W'(LEAD);
      phase <= first_phase;
      read_index <= '0;
      read_last <= READ_W'({count, 2'b00}) + READ_W'(FILL - 1);
    end else if (state == FE_READ) begin
      fs_rd_addr <= fs_rd_addr + FS_SADDR_W'(1);
      phase      <= phase + phase_step;
      read_index <= read_index + READ_W'(1);
    end
  end

  assign read_side = '{
          produce: (read_index >= READ_W'(FILL)),
          phase: read_index[1:0],
          last: read_done
      };

  // READ LATENCY
  logic                fetch_valid[FS_RD_LAT];
  logic  [THETA_W-1:0] fetch_theta[FS_RD_LAT];
  side_t               fetch_side [FS_RD_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < FS_RD_LAT; stage++) begin
        fetch_valid[stage] <= 1'b0;
      end
    end else begin
      fetch_valid[0] <= fs_rd_en;
      for (int unsigned stage = 1; stage < FS_RD_LAT; stage++) begin
        fetch_valid[stage] <= fetch_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    fetch_theta[0] <= phase[PHASE_W-1-:THETA_W];
    fetch_side[0]  <= read_side;
    for (int unsigned stage = 1; stage < FS_RD_LAT; stage++) begin
      fetch_theta[stage] <= fetch_theta[stage-1];
      fetch_side[stage]  <= fetch_side[stage-1];
    end
  end

  // DE-ROTATION
  logic signed [  IN_W-1:0] rotate_in_i;
  logic signed [  IN_W-1:0] rotate_in_q;
  logic                     rotate_valid;
  logic signed [ MIX_W-1:0] rotate_i;
  logic signed [ MIX_W-1:0] rotate_q;
  logic        [SIDE_W-1:0] rotate_side_bits;
  side_t                    rotate_side;

  assign rotate_in_i = IN_W'($signed(fs_rd_data[FS_W-1:0])) <<< 2;
  assign rotate_in_q = IN_W'($signed(fs_rd_data[FS_WORD_W-1:FS_W])) <<< 2;
  assign rotate_side = side_t'(rotate_side_bits);

  rdm_chan_cordic #(
      .SIDE_W(SIDE_W)
  ) u_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_valid[FS_RD_LAT-1]),
      .in_i     (rotate_in_i),
      .in_q     (rotate_in_q),
      .in_theta (fetch_theta[FS_RD_LAT-1]),
      .in_side  (fetch_side[FS_RD_LAT-1]),
      .out_valid(rotate_valid),
      .out_i    (rotate_i),
      .out_q    (rotate_q),
      .out_side (rotate_side_bits)
  );

  // MATCHED FILTER
  // The rotated rails stay below 2^15, so the two top bits of the rotator are dropped.
  logic signed [R_W-1:0] line_i     [MF_TAPS];
  logic signed [R_W-1:0] line_q     [MF_TAPS];
  logic                  line_valid;
  side_t                 line_side;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else begin
      line_valid <= rotate_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rotate_valid) begin
      line_i[0] <= R_W'(rotate_i);
      line_q[0] <= R_W'(rotate_q);
      for (int unsigned tap = 1; tap < MF_TAPS; tap++) begin
        line_i[tap] <= line_i[tap-1];
        line_q[tap] <= line_q[tap-1];
      end
      line_side <= rotate_side;
    end
  end

  // Pairs of equal taps are added first, and the centre tap stands alone.
  localparam int unsigned HALF_TAPS = MF_TAPS / 2;
  localparam int unsigned TERMS = HALF_TAPS + 1;

  logic signed [  PAIR_W-1:0] pair_i       [    TERMS];
  logic signed [  PAIR_W-1:0] pair_q       [    TERMS];
  logic signed [MF_ACC_W-1:0] product_i    [    TERMS];
  logic signed [MF_ACC_W-1:0] product_q    [    TERMS];
  logic signed [MF_ACC_W-1:0] group_i      [MF_GROUPS];
  logic signed [MF_ACC_W-1:0] group_q      [MF_GROUPS];
  logic signed [MF_ACC_W-1:0] upper_i;
  logic signed [MF_ACC_W-1:0] upper_q;
  logic signed [MF_ACC_W-1:0] lower_i;
  logic signed [MF_ACC_W-1:0] lower_q;
  logic signed [MF_ACC_W-1:0] rest_i;
  logic signed [MF_ACC_W-1:0] rest_q;
  logic signed [MF_ACC_W-1:0] filter_sum_i;
  logic signed [MF_ACC_W-1:0] filter_sum_q;
  logic                       mf_valid     [        4];
  side_t                      mf_side      [        4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < 4; stage++) begin
        mf_valid[stage] <= 1'b0;
      end
    end else begin
      mf_valid[0] <= line_valid;
      for (int unsigned stage = 1; stage < 4; stage++) begin
        mf_valid[stage] <= mf_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    mf_side[0] <= line_side;
    for (int unsigned stage = 1; stage < 4; stage++) begin
      mf_side[stage] <= mf_side[stage-1];
    end
  end

  // pre-add
  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < HALF_TAPS; term++) begin
      pair_i[term] <= PAIR_W'(line_i[term]) + PAIR_W'(line_i[MF_TAPS-1-term]);
      pair_q[term] <= PAIR_W'(line_q[term]) + PAIR_W'(line_q[MF_TAPS-1-term]);
    end
    pair_i[HALF_TAPS] <= PAIR_W'(line_i[HALF_TAPS]);
    pair_q[HALF_TAPS] <= PAIR_W'(line_q[HALF_TAPS]);
  end

  // products by the constant taps
  always_ff @(posedge clk) begin
    for (int unsigned term = 0; term < TERMS; term++) begin
      product_i[term] <= MF_ACC_W'(pair_i[term]) * MF_ACC_W'(MF_TAP[term]);
      product_q[term] <= MF_ACC_W'(pair_q[term]) * MF_ACC_W'(MF_TAP[term]);
    end
  end

  // sums of four, the rounding constant in the last group
  always_ff @(posedge clk) begin
    for (int unsigned group = 0; group < MF_GROUPS - 1; group++) begin
      group_i[group] <= (product_i[4*group] + product_i[4*group+1]) +
          (product_i[4*group+2] + product_i[4*group+3]);
      group_q[group] <= (product_q[4*group] + product_q[4*group+1]) +
          (product_q[4*group+2] + product_q[4*group+3]);
    end
    group_i[MF_GROUPS-1] <= product_i[TERMS-1] + MF_ACC_W'(1 << (TABLE_FRAC - 1));
    group_q[MF_GROUPS-1] <= product_q[TERMS-1] + MF_ACC_W'(1 << (TABLE_FRAC - 1));
  end

  always_ff @(posedge clk) begin
    upper_i <= group_i[0] + group_i[1];
    upper_q <= group_q[0] + group_q[1];
    lower_i <= group_i[2] + group_i[3];
    lower_q <= group_q[2] + group_q[3];
    rest_i  <= group_i[4];
    rest_q  <= group_q[4];
  end

  assign filter_sum_i = upper_i + lower_i + rest_i;
  assign filter_sum_q = upper_q + lower_q + rest_q;

  logic signed [     Y_W-1:0] filter_i;
  logic signed [     Y_W-1:0] filter_q;
  logic                       filter_valid;
  logic        [         1:0] filter_phase;
  logic                       filter_last;
  logic signed [WEIGHT_W-1:0] weight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filter_valid <= 1'b0;
    end else begin
      filter_valid <= mf_valid[3] && mf_side[3].produce;
    end
  end

  always_ff @(posedge clk) begin
    filter_i <= Y_W'(filter_sum_i >>> TABLE_FRAC);
    filter_q <= Y_W'(filter_sum_q >>> TABLE_FRAC);
    filter_phase <= mf_side[3].phase;
    filter_last <= mf_side[3].last;
    weight <= weight_row[mf_side[3].phase*WEIGHT_W+:WEIGHT_W];  // ahead of the multiply, for timing
  end

  // INTERPOLATION
  logic signed [INT_ACC_W-1:0] point_i;
  logic signed [INT_ACC_W-1:0] point_q;
  logic                        point_valid;
  logic        [          1:0] point_phase;
  logic                        point_last;
  logic signed [INT_ACC_W-1:0] interp_i;
  logic signed [INT_ACC_W-1:0] interp_q;
  logic signed [INT_ACC_W-1:0] interp_next_i;
  logic signed [INT_ACC_W-1:0] interp_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      point_valid <= 1'b0;
    end else begin
      point_valid <= filter_valid;
    end
  end

  always_ff @(posedge clk) begin
    point_i    <= INT_ACC_W'(filter_i) * INT_ACC_W'(weight);
    point_q    <= INT_ACC_W'(filter_q) * INT_ACC_W'(weight);
    point_phase <= filter_phase;
    point_last  <= filter_last;
  end

  always_comb begin
    if (point_phase == 2'd0) begin
      interp_next_i = point_i + INT_ACC_W'(1 << (INT_SHIFT - 1));
      interp_next_q = point_q + INT_ACC_W'(1 << (INT_SHIFT - 1));
    end else begin
      interp_next_i = interp_i + point_i;
      interp_next_q = interp_q + point_q;
    end
  end

  always_ff @(posedge clk) begin
    if (point_valid) begin
      interp_i <= interp_next_i;
      interp_q <= interp_next_q;
    end
  end

  // OUTPUT
  logic out_last;

  assign last_symbol = out_valid && out_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
      done      <= 1'b0;
    end else begin
      out_valid <= point_valid && point_phase == 2'd3;
      out_last  <= point_valid && point_last;
      done      <= last_symbol;
    end
  end

  always_ff @(posedge clk) begin
    if (point_valid && point_phase == 2'd3) begin
      out_i <= FE_W'(interp_next_i >>> INT_SHIFT);
      out_q <= FE_W'(interp_next_q >>> INT_SHIFT);
    end
  end

  always_ff @(posedge clk) begin
    if (state == FE_SETUP) begin
      out_index <= first;
    end else if (out_valid) begin
      out_index <= out_index + SYM_W'(1);
    end
  end

endmodule

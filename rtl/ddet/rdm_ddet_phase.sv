// Doppler phase of the detector: arg Z by vectoring, then the phasors of phi and -2 phi.
module rdm_ddet_phase #(
    parameter int unsigned ZAVG_W   = 40,
    parameter int unsigned PHASOR_W = 16
) (
    input logic                  clk,
    input logic                  rst_n,
          rdm_ddet_phase_if.unit phase
);

  localparam int unsigned XY_W = 22;
  localparam int unsigned ANGLE_W = 24;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned VEC_BITS = 17;  // vectoring input magnitude
  localparam int signed PHASOR_X0 = 39797;  // round(2^16 / K)

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_ABS,
    PH_NORM,
    PH_SHIFT,
    PH_VEC,
    PH_ROT1,
    PH_ROT2
  } phase_state_e;

  phase_state_e state;

  // NORMALIZATION
  logic        [ ZAVG_W-1:0] zmag_i;
  logic        [ ZAVG_W-1:0] zmag_q;
  logic        [ ZAVG_W-1:0] zmag_i_q;
  logic        [ ZAVG_W-1:0] zmag_q_q;
  logic        [ ZAVG_W-1:0] zmag_max;
  logic        [SHIFT_W-1:0] zbits;
  logic        [SHIFT_W-1:0] norm_shift;
  logic                      z_zero;
  logic signed [   XY_W-1:0] vec_x;
  logic signed [   XY_W-1:0] vec_y;
  logic                      vec_negate;

  // ROTATION
  logic signed [PHASOR_W-1:0] phi;
  logic signed [PHASOR_W-1:0] rot_angle;
  logic signed [    XY_W-1:0] rot_x;
  logic signed [    XY_W-1:0] rot_y;

  // CORDIC
  logic                      cordic_start;
  logic                      cordic_vectoring;
  logic signed [   XY_W-1:0] cordic_x_in;
  logic signed [   XY_W-1:0] cordic_y_in;
  logic signed [ANGLE_W-1:0] cordic_z_in;
  logic                      cordic_done;
  logic signed [   XY_W-1:0] cordic_x;
  logic signed [   XY_W-1:0] cordic_y;
  logic signed [ANGLE_W-1:0] cordic_z;

  function automatic logic signed [PHASOR_W-1:0] phasor_round(logic signed [XY_W-1:0] value);
    return PHASOR_W'((value + XY_W'(2)) >>> 2);
  endfunction

  // The angle wraps modulo one turn, so the bits above it are dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [PHASOR_W-1:0] phi_next();
    logic [ANGLE_W-1:0] biased;
    biased = cordic_z + ANGLE_W'(32);
    return z_zero ? '0 : biased[PHASOR_W+5:6];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SEQUENCE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PH_IDLE;
    end else begin
      case (state)
        PH_IDLE: begin
          if (phase.start) begin
            state <= PH_ABS;
          end
        end
        PH_ABS:   state <= PH_NORM;
        PH_NORM:  state <= PH_SHIFT;
        PH_SHIFT: state <= PH_VEC;
        PH_VEC: begin
          if (cordic_done) begin
            state <= PH_ROT1;
          end
        end
        PH_ROT1: begin
          if (cordic_done) begin
            state <= PH_ROT2;
          end
        end
        PH_ROT2: begin
          if (cordic_done) begin
            state <= PH_IDLE;
          end
        end
        default:  state <= PH_IDLE;
      endcase
    end
  end

  assign phase.done = (state == PH_ROT2) && cordic_done;

  // NORMALIZATION FOR THE VECTORING CORDIC
  always_comb begin
    zmag_i   = phase.z_i[ZAVG_W-1] ? ZAVG_W'(-phase.z_i) : ZAVG_W'(phase.z_i);
    zmag_q   = phase.z_q[ZAVG_W-1] ? ZAVG_W'(-phase.z_q) : ZAVG_W'(phase.z_q);
    zmag_max = (zmag_i_q > zmag_q_q) ? zmag_i_q : zmag_q_q;
    zbits    = '0;
    for (int unsigned bit_index = 0; bit_index < ZAVG_W; bit_index++) begin
      if (zmag_max[bit_index]) begin
        zbits = SHIFT_W'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == PH_ABS) begin
      zmag_i_q <= zmag_i;
      zmag_q_q <= zmag_q;
    end
    if (state == PH_NORM) begin
      norm_shift <= (zbits > SHIFT_W'(VEC_BITS)) ? zbits - SHIFT_W'(VEC_BITS) : '0;
      z_zero     <= (phase.z_i == '0) && (phase.z_q == '0);
    end
  end

  // After the shift both rails fit 18 bits, so the narrower copy keeps the sign.
  always_comb begin
    vec_x      = XY_W'(phase.z_i >>> norm_shift);
    vec_y      = XY_W'(phase.z_q >>> norm_shift);
    vec_negate = vec_x[XY_W-1];
  end

  // CORDIC CONTROL
  always_comb begin
    rot_angle = (state == PH_VEC) ? phi_next() : PHASOR_W'(-(2 * phi));
    case (rot_angle[PHASOR_W-1:PHASOR_W-2])
      2'd0: begin
        rot_x = XY_W'(PHASOR_X0);
        rot_y = '0;
      end
      2'd1: begin
        rot_x = '0;
        rot_y = XY_W'(PHASOR_X0);
      end
      2'd2: begin
        rot_x = -XY_W'(PHASOR_X0);
        rot_y = '0;
      end
      default: begin
        rot_x = '0;
        rot_y = -XY_W'(PHASOR_X0);
      end
    endcase
  end

  always_comb begin
    cordic_start     = 1'b0;
    cordic_vectoring = 1'b0;
    cordic_x_in      = '0;
    cordic_y_in      = '0;
    cordic_z_in      = '0;
    if (state == PH_SHIFT) begin
      cordic_start     = 1'b1;
      cordic_vectoring = 1'b1;
      cordic_x_in      = vec_negate ? -(vec_x <<< 2) : (vec_x <<< 2);
      cordic_y_in      = vec_negate ? -(vec_y <<< 2) : (vec_y <<< 2);
      cordic_z_in      = vec_negate ? ANGLE_W'(1 << 21) : '0;
    end else if ((state == PH_VEC || state == PH_ROT1) && cordic_done) begin
      cordic_start = 1'b1;
      cordic_x_in  = rot_x;
      cordic_y_in  = rot_y;
      cordic_z_in  = ANGLE_W'({rot_angle[PHASOR_W-3:0], 6'b0});
    end
  end

  always_ff @(posedge clk) begin
    if (state == PH_VEC && cordic_done) begin
      phi <= phi_next();
    end
    if (state == PH_ROT1 && cordic_done) begin
      phase.p1_cos <= phasor_round(cordic_x);
      phase.p1_sin <= phasor_round(cordic_y);
    end
    if (state == PH_ROT2 && cordic_done) begin
      phase.p2_cos <= phasor_round(cordic_x);
      phase.p2_sin <= phasor_round(cordic_y);
    end
  end

  rdm_ddet_cordic #(
      .XY_W(XY_W),
      .Z_W (ANGLE_W)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .vectoring(cordic_vectoring),
      .x_in     (cordic_x_in),
      .y_in     (cordic_y_in),
      .z_in     (cordic_z_in),
      .done     (cordic_done),
      .x_out    (cordic_x),
      .y_out    (cordic_y),
      .z_out    (cordic_z)
  );

endmodule

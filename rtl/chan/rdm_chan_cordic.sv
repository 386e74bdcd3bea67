// Pipelined CORDIC rotator that mixes one input sample down by its NCO phase.
module rdm_chan_cordic
  import rdm_pkg::*;
#(
    parameter  int unsigned SIDE_W  = 8,
    localparam int unsigned THETA_W = 18
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  logic signed [   IN_W-1:0] in_i,
    input  logic signed [   IN_W-1:0] in_q,
    input  logic        [THETA_W-1:0] in_theta,
    input  logic        [ SIDE_W-1:0] in_side,
    output logic                      out_valid,
    output logic signed [  MIX_W-1:0] out_i,
    output logic signed [  MIX_W-1:0] out_q,
    output logic        [ SIDE_W-1:0] out_side
);

  localparam int unsigned XY_W = 20;  // 4x input plus CORDIC gain
  localparam int unsigned ANGLE_W = 24;  // 2^-22 turn
  localparam int unsigned STAGES = CORDIC_ITER;

  function automatic logic signed [ANGLE_W-1:0] atan_step(int unsigned index);
    case (index)
      0:       return 24'sd524288;
      1:       return 24'sd309505;
      2:       return 24'sd163534;
      3:       return 24'sd83012;
      4:       return 24'sd41667;
      5:       return 24'sd20854;
      6:       return 24'sd10430;
      7:       return 24'sd5215;
      8:       return 24'sd2608;
      9:       return 24'sd1304;
      10:      return 24'sd652;
      11:      return 24'sd326;
      12:      return 24'sd163;
      13:      return 24'sd81;
      14:      return 24'sd41;
      default: return 24'sd20;
    endcase
  endfunction

  logic                      valid_stage[STAGES+1];
  logic        [ SIDE_W-1:0] side_stage [STAGES+1];
  logic signed [   XY_W-1:0] x_stage    [STAGES+1];
  logic signed [   XY_W-1:0] y_stage    [STAGES+1];
  logic signed [ANGLE_W-1:0] z_stage    [STAGES+1];

  // QUADRANT
  logic signed [     IN_W:0] i_wide;
  logic signed [     IN_W:0] q_wide;
  logic signed [     IN_W:0] x_quad;
  logic signed [     IN_W:0] y_quad;
  logic        [        1:0] quadrant;
  logic        [THETA_W-3:0] fraction;

  assign i_wide   = (IN_W + 1)'(in_i);
  assign q_wide   = (IN_W + 1)'(in_q);
  assign quadrant = in_theta[THETA_W-1-:2];
  assign fraction = in_theta[THETA_W-3:0];

  always_comb begin
    unique case (quadrant)
      2'd0: begin
        x_quad = i_wide;
        y_quad = q_wide;
      end
      2'd1: begin
        x_quad = q_wide;
        y_quad = -i_wide;
      end
      2'd2: begin
        x_quad = -i_wide;
        y_quad = -q_wide;
      end
      default: begin
        x_quad = -q_wide;
        y_quad = i_wide;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_stage[0] <= 1'b0;
    end else begin
      valid_stage[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    side_stage[0] <= in_side;
    x_stage[0]    <= XY_W'(x_quad) <<< 2;
    y_stage[0]    <= XY_W'(y_quad) <<< 2;
    z_stage[0]    <= -ANGLE_W'($signed({1'b0, fraction, 4'b0000}));
  end

  // ROTATION STEPS
  // One step a stage, because two chained steps put the sign of the first angle sum in front
  // of the second add and missed the clock.
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    logic signed [XY_W-1:0]    x_next;
    logic signed [XY_W-1:0]    y_next;
    logic signed [ANGLE_W-1:0] z_next;

    always_comb begin
      if (!z_stage[stage][ANGLE_W-1]) begin
        x_next = x_stage[stage] - (y_stage[stage] >>> stage);
        y_next = y_stage[stage] + (x_stage[stage] >>> stage);
        z_next = z_stage[stage] - atan_step(stage);
      end else begin
        x_next = x_stage[stage] + (y_stage[stage] >>> stage);
        y_next = y_stage[stage] - (x_stage[stage] >>> stage);
        z_next = z_stage[stage] + atan_step(stage);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_stage[stage+1] <= 1'b0;
      end else begin
        valid_stage[stage+1] <= valid_stage[stage];
      end
    end

    always_ff @(posedge clk) begin
      side_stage[stage+1] <= side_stage[stage];
      x_stage[stage+1]    <= x_next;
      y_stage[stage+1]    <= y_next;
      z_stage[stage+1]    <= z_next;
    end
  end

  // ROUNDING
  logic signed [XY_W-1:0] x_round;
  logic signed [XY_W-1:0] y_round;

  assign x_round = x_stage[STAGES] + XY_W'(2);
  assign y_round = y_stage[STAGES] + XY_W'(2);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_stage[STAGES];
    end
  end

  always_ff @(posedge clk) begin
    out_side <= side_stage[STAGES];
    out_i    <= MIX_W'(x_round >>> 2);
    out_q    <= MIX_W'(y_round >>> 2);
  end

endmodule

// Canceller's CORDIC rotator, laid out alone.
module rdm_ra_can_rot_wrap
  import rdm_ra_can_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,  // unused, the constraints name it
    input  logic signed [ ROT_W-1:0] x_in,
    input  logic signed [ ROT_W-1:0] y_in,
    input  logic        [TURN_W-1:0] phase,
    output logic signed [ ROT_W-1:0] x_out,
    output logic signed [ ROT_W-1:0] y_out
);

  rdm_ra_can_rot u_rot (
      .clk  (clk),
      .x_in (x_in),
      .y_in (y_in),
      .phase(phase),
      .x_out(x_out),
      .y_out(y_out)
  );

  wire unused_rst_n = rst_n;

endmodule

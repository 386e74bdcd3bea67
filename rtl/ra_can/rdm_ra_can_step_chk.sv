// Assertions on the canceller's timing and offset steps against whole-width arithmetic.
module rdm_ra_can_step_chk
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
#(
    parameter int unsigned NUM_W = EST_W + 15,
    parameter int unsigned DEN_W = EST_W + 9
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       start,
    input logic                       busy,
    input logic                       done,
    input logic signed [   EST_W-1:0] err,
    input logic signed [   EST_W-1:0] power,
    input logic signed [   EST_W-1:0] slope_re,
    input logic signed [   EST_W-1:0] slope_im,
    input logic                       div_start,
    input logic        [   NUM_W-1:0] div_num,
    input logic        [   DEN_W-1:0] div_den,
    input logic                       cordic_start,
    input logic signed [VEC_XY_W-1:0] cordic_x_in,
    input logic signed [VEC_XY_W-1:0] cordic_y_in,
    input logic signed [ ANGLE_W-1:0] cordic_z_in,
    input logic signed [    DT_W-1:0] time_step
);

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic int bit_length(longint value);
    int length;
    length = 0;
    for (int b = 0; b < 63; b++) if (value >= (64'sd1 <<< b)) length = b + 1;
    return length;
  endfunction

  // TIMING STEP
  longint numerator;
  longint denominator;
  longint steps;
  logic   time_step_right;

  assign numerator   = 2 * magnitude(longint'(err)) * EL_SCALE + 256 * longint'(power);
  assign denominator = 512 * longint'(power);
  assign steps       = magnitude(longint'(time_step));

  // floor(numerator / denominator), at most DT_MAX, by its bounds
  always_comb begin
    if (power == 0) time_step_right = time_step == 0;
    else if (steps == longint'(DT_MAX)) time_step_right = numerator >= DT_MAX * denominator;
    else
      time_step_right = steps * denominator <= numerator && numerator < (steps + 1) * denominator;
    if (err < 0 && time_step > 0 || err >= 0 && time_step < 0) time_step_right = 1'b0;
  end

  // OFFSET STEP
  longint largest;
  int     pre_shift;
  longint vector_x;
  longint vector_y;

  always_comb begin
    largest = magnitude(longint'(slope_re)) > magnitude(longint'(slope_im)) ?
        magnitude(longint'(slope_re)) : magnitude(longint'(slope_im));
    pre_shift = bit_length(largest) > VEC_PRESHIFT ? bit_length(largest) - VEC_PRESHIFT : 0;
    vector_x = longint'(slope_re) >>> pre_shift;
    vector_y = longint'(slope_im) >>> pre_shift;
  end

  // HANDSHAKE
  property p_start_idle;
    @(posedge clk) disable iff (!rst_n) start |-> !busy;
  endproperty
  assert property (p_start_idle);

  property p_estimates_still;
    @(posedge clk) disable iff (!rst_n) start || busy |-> $stable(
        err
    ) && $stable(
        power
    ) && $stable(
        slope_re
    ) && $stable(
        slope_im
    );
  endproperty
  assert property (p_estimates_still);

  // SETTLED SUMS
  property p_numerator;
    @(posedge clk) disable iff (!rst_n) div_start |->
        div_num == NUM_W'(numerator) && div_den == DEN_W'(denominator);
  endproperty
  assert property (p_numerator);

  property p_vector;
    @(posedge clk) disable iff (!rst_n) cordic_start |-> cordic_x_in == VEC_XY_W'(4 * magnitude(
        vector_x
    )) && cordic_y_in == VEC_XY_W'(4 * (vector_x < 0 ? -vector_y : vector_y)) &&
        cordic_z_in == (vector_x < 0 ? ANGLE_W'(1 << 21) : '0);
  endproperty
  assert property (p_vector);

  // RESULT
  property p_time_step;
    @(posedge clk) disable iff (!rst_n) done |-> time_step_right;
  endproperty
  assert property (p_time_step);

endmodule

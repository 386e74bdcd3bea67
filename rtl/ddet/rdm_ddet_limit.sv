// Soft limiter of the detector, one shift for both rails of a symbol.
module rdm_ddet_limit
  import rdm_pkg::*;
#(
    parameter int unsigned D2_W = 13
) (
    input  logic                     clk,
    input  logic                     find,    // take the shift from d2
    input  logic                     apply,   // round and clamp d2 by the shift
    input  logic signed [  D2_W-1:0] d2_i,
    input  logic signed [  D2_W-1:0] d2_q,
    output logic signed [SOFT_W-1:0] soft_i,
    output logic signed [SOFT_W-1:0] soft_q
);

  localparam int unsigned LIMIT_W = 3;
  localparam int unsigned SOFT_BITS = 6;  // magnitude bits kept
  localparam int unsigned SOFT_MAX = 63;
  localparam logic signed [D2_W:0] SOFT_HIGH = (D2_W + 1)'(SOFT_MAX);
  localparam logic signed [D2_W:0] SOFT_LOW = -(D2_W + 1)'(SOFT_MAX);

  // SHIFT
  // The bit length of the larger magnitude is that of the two magnitudes ORed.
  logic [   D2_W-1:0] mag_i;
  logic [   D2_W-1:0] mag_q;
  logic [   D2_W-1:0] mag_any;
  logic [  LIMIT_W:0] mag_bits;
  logic [LIMIT_W-1:0] limit_shift;

  always_comb begin
    mag_i    = d2_i[D2_W-1] ? D2_W'(-d2_i) : D2_W'(d2_i);
    mag_q    = d2_q[D2_W-1] ? D2_W'(-d2_q) : D2_W'(d2_q);
    mag_any  = mag_i | mag_q;
    mag_bits = '0;
    for (int unsigned bit_index = 0; bit_index < D2_W; bit_index++) begin
      if (mag_any[bit_index]) begin
        mag_bits = (LIMIT_W + 1)'(bit_index + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (find) begin
      limit_shift <= (mag_bits > (LIMIT_W + 1)'(SOFT_BITS)) ?
          LIMIT_W'(mag_bits - (LIMIT_W + 1)'(SOFT_BITS)) : '0;
    end
  end

  // ROUND AND CLAMP
  function automatic logic signed [SOFT_W-1:0] soft_limit(logic signed [D2_W-1:0] value,
                                                          logic [LIMIT_W-1:0] shift);
    logic signed [D2_W:0] rounded;
    rounded = {value[D2_W-1], value};
    if (shift != '0) begin
      rounded = ((rounded >>> (shift - LIMIT_W'(1))) + (D2_W + 1)'(1)) >>> 1;
    end
    if (rounded > SOFT_HIGH) begin
      return SOFT_W'(SOFT_HIGH);
    end
    if (rounded < SOFT_LOW) begin
      return SOFT_W'(SOFT_LOW);
    end
    return SOFT_W'(rounded);
  endfunction

  always_ff @(posedge clk) begin
    if (apply) begin
      soft_i <= soft_limit(d2_i, limit_shift);
      soft_q <= soft_limit(d2_q, limit_shift);
    end
  end

endmodule

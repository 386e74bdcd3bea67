// Detector sequencer to its shared multiplier: one complex pass of four products.
interface rdm_ddet_mul_if #(
    parameter int unsigned MUL_W = 21
);
  localparam int unsigned PROD_W = 2 * MUL_W;

  logic issue;  // held for the whole pass
  logic signed [MUL_W-1:0] a_re;
  logic signed [MUL_W-1:0] a_im;
  logic signed [MUL_W-1:0] b_re;
  logic signed [MUL_W-1:0] b_im;
  logic done;  // last cycle of the pass
  logic signed [PROD_W-1:0] result[4];  // a_re·b_re, a_im·b_im, a_im·b_re, a_re·b_im

  modport control(
      output issue,
      output a_re,
      output a_im,
      output b_re,
      output b_im,
      input done,
      input result
  );
  modport unit(
      input issue,
      input a_re,
      input a_im,
      input b_re,
      input b_im,
      output done,
      output result
  );
endinterface

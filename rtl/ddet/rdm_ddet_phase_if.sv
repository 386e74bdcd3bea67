// Detector sequencer to its phase unit: arg Z and the two correction phasors.
interface rdm_ddet_phase_if #(
    parameter int unsigned ZAVG_W   = 40,
    parameter int unsigned PHASOR_W = 16
);
  logic                       start;  // Z is final from the next cycle and held until done
  logic signed [  ZAVG_W-1:0] z_i;
  logic signed [  ZAVG_W-1:0] z_q;
  logic                       done;  // P1 and P2 are valid from the next cycle
  logic signed [PHASOR_W-1:0] p1_cos;  // rot(phi)
  logic signed [PHASOR_W-1:0] p1_sin;
  logic signed [PHASOR_W-1:0] p2_cos;  // rot(-2 phi)
  logic signed [PHASOR_W-1:0] p2_sin;

  modport control(
      output start,
      output z_i,
      output z_q,
      input done,
      input p1_cos,
      input p1_sin,
      input p2_cos,
      input p2_sin
  );
  modport unit(
      input start,
      input z_i,
      input z_q,
      output done,
      output p1_cos,
      output p1_sin,
      output p2_cos,
      output p2_sin
  );
endinterface

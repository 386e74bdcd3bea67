// Detector's fine timing and frequency step, laid out alone.
module rdm_ra_det_fine_wrap
  import rdm_ra_pkg::*;
  import rdm_ra_det_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                start,
    input  rec_t                position,
    input  logic  [FS_ADDR_W:0] base,
    output logic                done,
    output cand_t               cand
);

  rdm_ra_det_fine u_fine (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (start),
      .position(position),
      .base    (base),
      .done    (done),
      .cand    (cand)
  );

endmodule

// Canceller's burst symbol store, laid out alone.
module rdm_ra_can_sym_wrap
  import rdm_ra_pkg::*;
  import rdm_ra_can_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                     start,
    input  logic [             63:0] sync,
    input  logic [RA_SYNC_LEN_W-1:0] sync_len,
    input  logic [              4:0] rows,
    input  logic [              4:0] cols,
    input  logic [    PAYLOAD_W-1:0] bits,
    output logic                     done,

    input  logic [  SYM_IDX_W-1:0] est_index,
    output logic [PHASE_IDX_W-1:0] est_phase,
    input  logic [  SYM_IDX_W-1:0] track_index,
    output logic [PHASE_IDX_W-1:0] track_phase
);

  rdm_ra_can_sym u_sym (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .sync       (sync),
      .sync_len   (sync_len),
      .rows       (rows),
      .cols       (cols),
      .bits       (bits),
      .done       (done),
      .est_index  (est_index),
      .est_phase  (est_phase),
      .track_index(track_index),
      .track_phase(track_phase)
  );

endmodule

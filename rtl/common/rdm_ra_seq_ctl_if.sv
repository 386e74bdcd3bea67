// Control and sequencer: flush of the frame in SIC and the status of every frame that leaves SIC.
interface rdm_ra_seq_ctl_if #(
    parameter int unsigned NUM_CAR = 4
);
  import rdm_ra_pkg::*;

  logic [NUM_CAR-1:0] flush;  // one cycle: end the carrier's frame after its current step
  logic [NUM_CAR-1:0] busy;  // the carrier has a frame in SIC

  logic                            frame_valid;  // one cycle: a frame left SIC
  logic          [      CAR_W-1:0] frame_car;
  logic          [FRAME_NUM_W-1:0] frame_number;
  frame_status_e                   frame_status;
  logic          [     IMAX_W-1:0] frame_passes;
  logic          [            7:0] frame_candidates;
  logic          [            7:0] frame_decodes;  // accepted bursts
  logic          [            7:0] frame_errors;  // CRC or header failures
  logic          [            7:0] frame_duplicates;

  modport ctrl(
      output flush,
      input busy,
      input frame_valid,
      input frame_car,
      input frame_number,
      input frame_status,
      input frame_passes,
      input frame_candidates,
      input frame_decodes,
      input frame_errors,
      input frame_duplicates
  );
  modport seq(
      input flush,
      output busy,
      output frame_valid,
      output frame_car,
      output frame_number,
      output frame_status,
      output frame_passes,
      output frame_candidates,
      output frame_decodes,
      output frame_errors,
      output frame_duplicates
  );
endinterface

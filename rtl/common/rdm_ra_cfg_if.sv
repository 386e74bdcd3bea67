// Control and frame collector: active sets, frame boundaries, retune and flush.
interface rdm_ra_cfg_if #(
    parameter int unsigned NUM_CAR = 4
);
  import rdm_pkg::*;
  import rdm_ra_pkg::*;

  // control to collector
  ra_cfg_t cfg[NUM_CAR];  // set in force for the next frame start
  logic [NUM_CAR-1:0] retune;  // one cycle: the next frame started is dropped as RETUNE
  logic [NUM_CAR-1:0] flush;  // one cycle: drop the frame in collection

  // collector to control
  logic [NUM_CAR-1:0] collecting;  // a frame is being written; cfg must not change while high
  logic [NUM_CAR-1:0] in_collection;  // a frame is in collection
  logic [COUNT_W-1:0] last_stamp[NUM_CAR];  // stamp of the carrier's last stored sample

  modport ctrl(
      output cfg,
      output retune,
      output flush,
      input collecting,
      input in_collection,
      input last_stamp
  );
  modport fcol(
      input cfg,
      input retune,
      input flush,
      output collecting,
      output in_collection,
      output last_stamp
  );
endinterface

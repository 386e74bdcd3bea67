// Frame collector and sequencer: hand-over of a full bank and its return.
interface rdm_ra_frame_if #(
    parameter int unsigned NUM_CAR = 4
);
  import rdm_ra_pkg::*;

  // collector to sequencer; the sequencer takes every hand-over and may hold both banks of a
  // carrier, one in SIC and one waiting
  logic [NUM_CAR-1:0] done;  // one cycle: a frame is complete
  logic [NUM_CAR-1:0] done_bank;
  logic [FRAME_NUM_W-1:0] done_number[NUM_CAR];
  ra_cfg_t done_cfg[NUM_CAR];  // snapshot taken at the frame's first sample

  // sequencer to collector
  logic [NUM_CAR-1:0] release_bank;  // one cycle: a bank is returned
  logic [NUM_CAR-1:0] release_which;  // the bank returned

  modport fcol(
      output done,
      output done_bank,
      output done_number,
      output done_cfg,
      input release_bank,
      input release_which
  );
  modport seq(
      input done,
      input done_bank,
      input done_number,
      input done_cfg,
      output release_bank,
      output release_which
  );
  modport monitor(
      input done,
      input done_bank,
      input done_number,
      input done_cfg,
      input release_bank,
      input release_which
  );
endinterface

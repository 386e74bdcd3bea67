// Sequencer and acceptor: context of the candidate being decoded, and the acceptor's outcome.
interface rdm_ra_acc_if;
  import rdm_ra_pkg::*;

  // sequencer to acceptor, before the candidate's OPEN reaches the acceptor
  logic                      start;  // one cycle: a candidate's decode begins
  logic                      frame_start;  // one cycle: a new frame, clear the resolved table
  logic    [      CAR_W-1:0] car;
  logic    [FRAME_NUM_W-1:0] number;
  logic    [     SLOT_W-1:0] slot;
  logic    [     IMAX_W-1:0] pass;
  cand_t                     cand;
  ra_cfg_t                   cfg;

  // acceptor to sequencer
  logic                      result;  // one cycle: the burst is judged; when OK, replayed to OUT
  acc_outcome_e              outcome;
  logic                      twin_valid;  // OK with two replicas
  logic         [SLOT_W-1:0] twin_slot;

  modport seq(
      output start,
      output frame_start,
      output car,
      output number,
      output slot,
      output pass,
      output cand,
      output cfg,
      input result,
      input outcome,
      input twin_valid,
      input twin_slot
  );
  modport acc(
      input start,
      input frame_start,
      input car,
      input number,
      input slot,
      input pass,
      input cand,
      input cfg,
      output result,
      output outcome,
      output twin_valid,
      output twin_slot
  );
  modport monitor(
      input start,
      input frame_start,
      input car,
      input number,
      input slot,
      input pass,
      input cand,
      input cfg,
      input result,
      input outcome,
      input twin_valid,
      input twin_slot
  );
endinterface

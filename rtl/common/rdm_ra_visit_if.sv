// Sequencer to detector: one slot visit, and the candidates found, strongest first.
interface rdm_ra_visit_if;
  import rdm_ra_pkg::*;

  logic                 valid;
  logic                 ready;
  logic    [ CAR_W-1:0] car;
  logic    [SLOT_W-1:0] slot;
  ra_cfg_t              cfg;

  logic        done;  // one cycle: the visit's detection is complete
  logic  [1:0] count;  // 0, 1 or 2 candidates
  cand_t       cand                                                  [CAND_MAX];

  modport seq(
      output valid,
      output car,
      output slot,
      output cfg,
      input ready,
      input done,
      input count,
      input cand
  );
  modport det(
      input valid,
      input car,
      input slot,
      input cfg,
      output ready,
      output done,
      output count,
      output cand
  );
  modport monitor(
      input valid,
      input ready,
      input car,
      input slot,
      input cfg,
      input done,
      input count,
      input cand
  );
endinterface

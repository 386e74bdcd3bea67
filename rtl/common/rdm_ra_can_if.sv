// Sequencer and acceptor to canceller: cancel an accepted burst on its own slot and its twin's.
interface rdm_ra_can_if;
  import rdm_ra_pkg::*;

  // sequencer to canceller
  logic                 valid;
  logic                 ready;
  logic    [SLOT_W-1:0] slot;
  logic                 twin_valid;
  logic    [SLOT_W-1:0] twin_slot;
  cand_t                cand;  // detector's estimates, the starting point of re-estimation
  ra_cfg_t              cfg;

  // acceptor to canceller, stable from the acceptor's OK result until the canceller is done
  logic [PAYLOAD_W-1:0] bits;  // payload bit b in bit b

  // canceller to sequencer
  logic  done;  // one cycle: both subtractions are written
  logic  touch_prev;  // the own burst's span reaches into slot - 1
  logic  touch_next;  // and into slot + 1
  logic  twin_touch_prev;
  logic  twin_touch_next;
  cand_t refined;  // refined timing and offset of the own burst

  modport seq(
      output valid,
      output slot,
      output twin_valid,
      output twin_slot,
      output cand,
      output cfg,
      input ready,
      input done,
      input touch_prev,
      input touch_next,
      input twin_touch_prev,
      input twin_touch_next,
      input refined
  );
  modport acc(output bits);
  modport can(
      input valid,
      input slot,
      input twin_valid,
      input twin_slot,
      input cand,
      input cfg,
      input bits,
      output ready,
      output done,
      output touch_prev,
      output touch_next,
      output twin_touch_prev,
      output twin_touch_next,
      output refined
  );
  modport monitor(
      input valid,
      input ready,
      input slot,
      input twin_valid,
      input twin_slot,
      input cand,
      input cfg,
      input bits,
      input done,
      input touch_prev,
      input touch_next,
      input twin_touch_prev,
      input twin_touch_next,
      input refined
  );
endinterface

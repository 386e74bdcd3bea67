// Timing recovery to Doppler detector: the two ISI-free points of one symbol.
interface rdm_tim_ddet_if;
  import rdm_pkg::*;

  logic                      valid;
  logic                      ready;
  item_hdr_t                 hdr;
  logic signed [  ISI_W-1:0] xm_i;  // point at tau - 1/4 symbol
  logic signed [  ISI_W-1:0] xm_q;
  logic signed [  ISI_W-1:0] xp_i;  // point at tau + 1/4 symbol
  logic signed [  ISI_W-1:0] xp_q;
  logic                      present;
  logic        [LEVEL_W-1:0] level;
  logic                      track;  // loop mode of this symbol

  modport source(
      output valid,
      output hdr,
      output xm_i,
      output xm_q,
      output xp_i,
      output xp_q,
      output present,
      output level,
      output track,
      input ready
  );
  modport sink(
      input valid,
      input hdr,
      input xm_i,
      input xm_q,
      input xp_i,
      input xp_q,
      input present,
      input level,
      input track,
      output ready
  );
  modport monitor(
      input valid,
      input ready,
      input hdr,
      input xm_i,
      input xm_q,
      input xp_i,
      input xp_q,
      input present,
      input level,
      input track
  );
endinterface

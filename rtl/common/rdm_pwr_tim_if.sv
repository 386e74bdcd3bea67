// Power detector to timing recovery: the sample with its power flags.
interface rdm_pwr_tim_if;
  import rdm_pkg::*;

  logic                      valid;
  logic                      ready;
  item_hdr_t                 hdr;
  logic signed [ SAMP_W-1:0] i;
  logic signed [ SAMP_W-1:0] q;
  logic                      present;
  logic        [LEVEL_W-1:0] level;

  modport source(
      output valid,
      output hdr,
      output i,
      output q,
      output present,
      output level,
      input ready
  );
  modport sink(input valid, input hdr, input i, input q, input present, input level, output ready);
  modport monitor(
      input valid,
      input ready,
      input hdr,
      input i,
      input q,
      input present,
      input level
  );
endinterface

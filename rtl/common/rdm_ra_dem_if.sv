// Sequencer to burst demodulator: demodulate one candidate and queue its block to the decoder.
interface rdm_ra_dem_if;
  import rdm_ra_pkg::*;

  logic                valid;
  logic                ready;
  logic    [CAR_W-1:0] car;
  cand_t               cand;
  ra_cfg_t             cfg;
  logic                done;  // one cycle: OPEN, BLOCK and CLOSE have been taken by the decoder

  modport seq(output valid, output car, output cand, output cfg, input ready, input done);
  modport dem(input valid, input car, input cand, input cfg, output ready, output done);
  modport monitor(input valid, input ready, input car, input cand, input cfg, input done);
endinterface

// Framer events counted by control.
interface rdm_frm_evt_if;
  import rdm_pkg::*;

  logic            fade_onset;  // present fell inside a burst
  logic [CH_W-1:0] fade_ch;

  modport framer(output fade_onset, output fade_ch);
  modport ctrl(input fade_onset, input fade_ch);
endinterface

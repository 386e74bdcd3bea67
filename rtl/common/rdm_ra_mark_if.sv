// Control to frame collector: frame marks with the stamp of the marked sample.
interface rdm_ra_mark_if;
  import rdm_pkg::*;

  logic               valid;  // a marked sample was accepted
  logic [COUNT_W-1:0] stamp;  // its stamp
  logic [COUNT_W-1:0] count;  // stamp of the next sample to arrive

  modport ctrl(output valid, output stamp, output count);
  modport fcol(input valid, input stamp, input count);
endinterface

// Framer to decoder: OPEN, BLOCK and CLOSE jobs and APPLY markers.
interface rdm_frm_dec_if;
  import rdm_pkg::*;

  logic             valid;
  logic             ready;
  item_hdr_t        hdr;
  job_e             job;
  logic             half;  // BLOCK: deinterleaver half
  logic       [4:0] rows;  // BLOCK: R, 1..16
  logic       [4:0] cols;  // BLOCK: C, 1..16
  end_cause_e       cause;  // CLOSE

  modport source(
      output valid,
      output hdr,
      output job,
      output half,
      output rows,
      output cols,
      output cause,
      input ready
  );
  modport sink(
      input valid,
      input hdr,
      input job,
      input half,
      input rows,
      input cols,
      input cause,
      output ready
  );
  modport monitor(
      input valid,
      input ready,
      input hdr,
      input job,
      input half,
      input rows,
      input cols,
      input cause
  );
endinterface

// Decoder to output: OPEN, one decoded payload symbol per PAY item, CLOSE, APPLY markers.
interface rdm_dec_out_if;
  import rdm_pkg::*;

  logic             valid;
  logic             ready;
  item_hdr_t        hdr;
  oitem_e           item;
  logic       [1:0] bits;  // PAY: z1 in bit 0, z2 in bit 1
  logic             fade;  // PAY: fade tag of the symbol
  logic             mismatch;  // PAY: decoded point differs from the hard decision
  end_cause_e       cause;  // CLOSE

  modport source(
      output valid,
      output hdr,
      output item,
      output bits,
      output fade,
      output mismatch,
      output cause,
      input ready
  );
  modport sink(
      input valid,
      input hdr,
      input item,
      input bits,
      input fade,
      input mismatch,
      input cause,
      output ready
  );
  modport monitor(
      input valid,
      input ready,
      input hdr,
      input item,
      input bits,
      input fade,
      input mismatch,
      input cause
  );
endinterface

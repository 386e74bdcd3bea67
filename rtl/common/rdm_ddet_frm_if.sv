// Differential detector to framer: one soft detected symbol.
interface rdm_ddet_frm_if;
  import rdm_pkg::*;

  logic                     valid;
  logic                     ready;
  item_hdr_t                hdr;
  logic signed [SOFT_W-1:0] soft_i;
  logic signed [SOFT_W-1:0] soft_q;
  logic                     present;

  modport source(
      output valid,
      output hdr,
      output soft_i,
      output soft_q,
      output present,
      input ready
  );
  modport sink(input valid, input hdr, input soft_i, input soft_q, input present, output ready);
  modport monitor(input valid, input ready, input hdr, input soft_i, input soft_q, input present);
endinterface

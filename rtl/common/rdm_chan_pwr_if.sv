// Channelizer to power detector: one 4-sps complex sample per item.
interface rdm_chan_pwr_if;
  import rdm_pkg::*;

  logic                     valid;
  logic                     ready;
  item_hdr_t                hdr;
  logic signed [SAMP_W-1:0] i;
  logic signed [SAMP_W-1:0] q;

  modport source(output valid, output hdr, output i, output q, input ready);
  modport sink(input valid, input hdr, input i, input q, output ready);
  modport monitor(input valid, input ready, input hdr, input i, input q);
endinterface

// Decoder read port into the framer's deinterleaver; data two cycles after the address.
interface rdm_dil_rd_if;
  import rdm_pkg::*;

  logic             en;
  logic [ CH_W-1:0] ch;
  logic             half;
  logic [      3:0] row;
  logic [      3:0] col;
  logic [DIL_W-1:0] data;

  modport reader(output en, output ch, output half, output row, output col, input data);
  modport owner(input en, input ch, input half, input row, input col, output data);
endinterface

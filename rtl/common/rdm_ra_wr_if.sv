// Frame collector to frame store: one stored sample into the collect bank.
interface rdm_ra_wr_if;
  import rdm_ra_pkg::*;

  logic                 valid;
  logic [    CAR_W-1:0] car;
  logic                 bank;
  logic [FS_ADDR_W-1:0] addr;
  logic [FS_WORD_W-1:0] data;  // [11:0] I, [23:12] Q

  modport fcol(output valid, output car, output bank, output addr, output data);
  modport fbuf(input valid, input car, input bank, input addr, input data);
endinterface

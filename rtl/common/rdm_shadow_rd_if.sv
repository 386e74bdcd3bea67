// Read port of the frozen shadow store, one per client unit.
interface rdm_shadow_rd_if;
  import rdm_pkg::*;

  logic            req;
  logic [CH_W-1:0] ch;
  logic [     3:0] word;
  logic            gnt;  // request taken this cycle
  logic            rvalid;  // data of the oldest granted request
  logic [    31:0] rdata;

  modport client(output req, output ch, output word, input gnt, input rvalid, input rdata);
  modport server(input req, input ch, input word, output gnt, output rvalid, output rdata);
endinterface

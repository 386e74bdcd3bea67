// Host access to the coefficient RAM; the lock check is done in control.
interface rdm_coef_if;
  import rdm_pkg::*;

  logic                        req;
  logic                        write;
  logic        [   BANK_W-1:0] bank;
  logic        [FIR_TAP_W-1:0] tap;
  logic signed [   COEF_W-1:0] wdata;
  logic                        ack;  // one cycle, request done
  logic signed [   COEF_W-1:0] rdata;  // valid with ack on a read

  modport host(
      output req,
      output write,
      output bank,
      output tap,
      output wdata,
      input ack,
      input rdata
  );
  modport ram(input req, input write, input bank, input tap, input wdata, output ack, output rdata);
endinterface

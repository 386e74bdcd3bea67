// Control and framer park handshake.
interface rdm_park_if #(
    parameter int unsigned NUM_CH = 48
);
  import rdm_pkg::*;

  logic [ NUM_CH-1:0] req;  // commit waiting for an idle point
  logic [STAMP_W-1:0] commit_stamp                             [NUM_CH];  // n_c, low bits
  logic               report_valid;
  logic [   CH_W-1:0] report_ch;
  logic [STAMP_W-1:0] report_stamp;  // n_p

  modport ctrl(
      output req,
      output commit_stamp,
      input report_valid,
      input report_ch,
      input report_stamp
  );
  modport framer(
      input req,
      input commit_stamp,
      output report_valid,
      output report_ch,
      output report_stamp
  );
endinterface

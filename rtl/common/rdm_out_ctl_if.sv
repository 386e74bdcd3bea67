// Control and output: quotas, page use, marker retirement and burst events.
interface rdm_out_ctl_if #(
    parameter int unsigned NUM_CH     = 48,
    parameter int unsigned PAGE_CNT_W = 10
);
  import rdm_pkg::*;

  logic [PAGE_CNT_W-1:0] quota[NUM_CH];  // quota in force, in pages
  logic [PAGE_CNT_W-1:0] held[NUM_CH];  // pages the channel holds now
  logic retire_valid;  // an APPLY marker reached the output
  logic [CH_W-1:0] retire_ch;
  logic drop_valid;  // a burst was dropped whole
  logic [CH_W-1:0] drop_ch;
  logic deliver_valid;  // the last word of a burst left m_axis
  logic [CH_W-1:0] deliver_ch;
  logic close_valid;  // a CLOSE item reached the output unit
  logic [CH_W-1:0] close_ch;
  end_cause_e close_cause;

  modport ctrl(
      output quota,
      input held,
      input retire_valid,
      input retire_ch,
      input drop_valid,
      input drop_ch,
      input deliver_valid,
      input deliver_ch,
      input close_valid,
      input close_ch,
      input close_cause
  );
  modport out(
      input quota,
      output held,
      output retire_valid,
      output retire_ch,
      output drop_valid,
      output drop_ch,
      output deliver_valid,
      output deliver_ch,
      output close_valid,
      output close_ch,
      output close_cause
  );
endinterface

// Control to channelizer: sweep membership, injection and the frozen channelizer fields.
interface rdm_sched_if #(
    parameter int unsigned NUM_CH = 48
);
  import rdm_pkg::*;

  // channelizer to control
  logic            sample_valid;  // a sample was accepted for a sweep
  logic            overrun;  // a sample was dropped
  logic            inject_valid;  // an APPLY marker left the channel's slot
  logic [CH_W-1:0] inject_ch;

  // control to channelizer
  logic  [COUNT_W-1:0] sample_count;  // stamp of the next sample to arrive
  logic  [ NUM_CH-1:0] active_en;
  logic  [ NUM_CH-1:0] inject_due;  // for the sample being swept
  logic  [ NUM_CH-1:0] inject_flush;
  logic  [ NUM_CH-1:0] pend_en;
  rate_e               pend_rate                                           [NUM_CH];
  logic  [ BANK_W-1:0] pend_bank                                           [NUM_CH];
  logic  [       31:0] pend_freq                                           [NUM_CH];

  modport chan(
      output sample_valid,
      output overrun,
      output inject_valid,
      output inject_ch,
      input sample_count,
      input active_en,
      input inject_due,
      input inject_flush,
      input pend_en,
      input pend_rate,
      input pend_bank,
      input pend_freq
  );
  modport ctrl(
      input sample_valid,
      input overrun,
      input inject_valid,
      input inject_ch,
      output sample_count,
      output active_en,
      output inject_due,
      output inject_flush,
      output pend_en,
      output pend_rate,
      output pend_bank,
      output pend_freq
  );
endinterface

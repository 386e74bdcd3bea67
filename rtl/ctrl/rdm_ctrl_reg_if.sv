// Register block and the rest of control: host requests, channel status and events.
interface rdm_ctrl_reg_if #(
    parameter  int unsigned NUM_CH     = 48,
    parameter  int unsigned PAGE_CNT_W = 10,
    localparam int unsigned IDX_W      = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
);
  import rdm_pkg::*;

  // shadow store host port
  logic             host_req;
  logic             host_write;
  logic [IDX_W-1:0] host_ch;
  logic [      3:0] host_word;
  logic [     31:0] host_wdata;
  logic             host_gnt;
  logic             host_rvalid;
  logic [     31:0] host_rdata;

  // accepted command, in the cycle its access completes
  logic             cmd_valid;
  logic [IDX_W-1:0] cmd_ch;
  logic             cmd_flush;

  // shadow words that the apply sequencer keeps in flops
  logic ctrl_write;
  logic freq_write;

  // stamp registers, read data the next cycle
  logic             stamp_read;
  logic [IDX_W-1:0] stamp_ch;
  logic [      1:0] stamp_sel;  // 0 restart, 1 commit, 2 park
  logic [     31:0] stamp_rdata;

  // counter tables: BURST_COUNT, FALSE_ALARMS, FADE_ONSETS
  logic [      2:0] count_op;
  logic             count_clear;
  logic [IDX_W-1:0] count_ch;
  logic [     31:0] count_rdata [3];

  // admission candidate of a command
  logic                  cand_start;
  logic [           2:0] cand_units;
  logic [PAGE_CNT_W-1:0] cand_quota;
  logic                  cand_done;
  logic                  cand_ok;
  logic [           7:0] rate_used;
  logic [PAGE_CNT_W-1:0] pages_used;

  // channel status
  apply_state_e                  state        [NUM_CH];
  logic         [    NUM_CH-1:0] active_en;
  rate_e                         active_rate  [NUM_CH];
  logic         [    BANK_W-1:0] active_bank  [NUM_CH];
  logic         [PAGE_CNT_W-1:0] active_quota [NUM_CH];
  logic         [PAGE_CNT_W-1:0] held         [NUM_CH];
  logic         [    NUM_CH-1:0] pend_en;
  rate_e                         pend_rate    [NUM_CH];
  logic         [ NUM_BANKS-1:0] bank_locked;
  logic         [          31:0] sample_count;

  // a park report moved its channel out of WAIT_IDLE
  logic             report_taken;
  logic [IDX_W-1:0] report_ch;

  // interrupt causes
  logic apply_done;
  logic drop_event;
  logic overrun_event;
  logic internal_event;

  modport regs(
      output host_req,
      output host_write,
      output host_ch,
      output host_word,
      output host_wdata,
      input host_gnt,
      input host_rvalid,
      input host_rdata,
      output cmd_valid,
      output cmd_ch,
      output cmd_flush,
      output ctrl_write,
      output freq_write,
      output stamp_read,
      output stamp_ch,
      output stamp_sel,
      input stamp_rdata,
      output count_op,
      output count_clear,
      output count_ch,
      input count_rdata,
      output cand_start,
      output cand_units,
      output cand_quota,
      input cand_done,
      input cand_ok,
      input rate_used,
      input pages_used,
      input state,
      input active_en,
      input active_rate,
      input active_bank,
      input active_quota,
      input held,
      input pend_en,
      input pend_rate,
      input bank_locked,
      input sample_count,
      input report_taken,
      input report_ch,
      input apply_done,
      input drop_event,
      input overrun_event,
      input internal_event
  );

  modport core(
      input host_req,
      input host_write,
      input host_ch,
      input host_word,
      input host_wdata,
      output host_gnt,
      output host_rvalid,
      output host_rdata,
      input cmd_valid,
      input cmd_ch,
      input cmd_flush,
      input ctrl_write,
      input freq_write,
      input stamp_read,
      input stamp_ch,
      input stamp_sel,
      output stamp_rdata,
      input count_op,
      input count_clear,
      input count_ch,
      output count_rdata,
      input cand_start,
      input cand_units,
      input cand_quota,
      output cand_done,
      output cand_ok,
      output rate_used,
      output pages_used,
      output state,
      output active_en,
      output active_rate,
      output active_bank,
      output active_quota,
      output held,
      output pend_en,
      output pend_rate,
      output bank_locked,
      output sample_count,
      output report_taken,
      output report_ch,
      output apply_done,
      output drop_event,
      output overrun_event,
      output internal_event
  );
endinterface

// Framer state machine applied to each symbol after its correlation, and APPLY marker handling.
module rdm_frm_tail
  import rdm_pkg::*;
  import rdm_frm_pkg::*;
#(
    parameter  int unsigned NUM_CH     = 48,
    localparam int unsigned CH_IDX_W   = (NUM_CH > 1) ? $clog2(NUM_CH) : 1,
    localparam int unsigned DIL_ADDR_W = CH_IDX_W + 1 + 2 * POS_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    // result of the correlator
    input  logic                    res_valid,
    // The threshold and the history position are spent in the correlator.
    // verilator lint_off UNUSEDSIGNAL
    input  desc_t                   res_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    res_detect,
    input  logic                    commit_due,    // park request with a due stamp for this symbol
    // loader
    input  logic                    load_done,
    input  cfg_t                    load_cfg,
    // context writes
    output logic                    state_we,
    output logic   [  CH_IDX_W-1:0] state_ch,
    output state_t                  state_wdata,
    output logic                    cfg_we,
    output cfg_t                    cfg_wdata,
    // deinterleaver write
    output logic                    dil_we,
    output logic   [DIL_ADDR_W-1:0] dil_addr,
    output logic   [     DIL_W-1:0] dil_wdata,
    // jobs
    output logic                    job_push,
    output job_t                    job,
    // burst-state feedback
    output logic                    fb_step,
    output logic                    fb_restart,
    output logic   [  CH_IDX_W-1:0] fb_ch,
    output logic                    fb_burst,
    output logic                    marker_done,
    // park report and fade events
    output logic                    report_valid,
    output logic   [      CH_W-1:0] report_ch,
    output logic   [   STAMP_W-1:0] report_stamp,
    output logic                    fade_onset,
    output logic   [      CH_W-1:0] fade_ch
);

  // MARKER STATES
  typedef enum logic [1:0] {
    MARK_IDLE,
    MARK_APPLY,
    MARK_LOAD
  } mark_e;

  mark_e     mark_state;
  item_hdr_t mark_hdr;
  logic      mark_half;

  // SYMBOL STEP
  // The history position and the live flag are spent before the tail.
  // verilator lint_off UNUSEDSIGNAL
  item_t                      item;
  // verilator lint_on UNUSEDSIGNAL
  state_t                     state;
  tail_cfg_t                  cfg;
  state_t                     next;
  logic                       symbol;
  logic                       apply;
  logic                       armed;
  logic      [FADE_RUN_W-1:0] fade_run;
  logic      [   INDEX_W-1:0] window_last;
  logic                       last_row;
  logic                       block_end;
  logic                       data_job;
  job_t                       data_job_fields;
  logic                       data_report;
  logic                       data_onset;

  assign item        = res_desc.item;
  assign state       = res_desc.state;
  assign cfg         = res_desc.cfg;
  assign apply       = item.hdr.kind == KIND_APPLY;
  assign symbol      = res_valid && !apply;
  assign window_last = INDEX_W'(cfg.post_len) + INDEX_W'(cfg.post_win) - 1'b1;
  assign last_row    = {1'b0, state.row} == cfg.rows - 1'b1;
  assign block_end   = last_row && {1'b0, state.col} == cfg.cols - 1'b1;
  assign armed       = state.armed || commit_due;

  always_comb begin
    next                 = state;
    next.armed           = armed;
    fade_run             = state.fade_run;
    data_job             = 1'b0;
    data_report          = 1'b0;
    data_onset           = 1'b0;
    dil_we               = 1'b0;
    data_job_fields      = '0;
    data_job_fields.hdr  = '{ch: item.hdr.ch, kind: KIND_DATA, flush: 1'b0, stamp: item.hdr.stamp};
    data_job_fields.half = state.half;
    data_job_fields.rows = cfg.rows;
    data_job_fields.cols = cfg.cols;

    if (!state.in_payload) begin
      // search, park
      if (state.searched != '1) begin
        next.searched = state.searched + 1'b1;
      end
      if (!state.parked && armed && !item.present) begin
        next.parked = 1'b1;
        data_report = symbol;
      end else if (!state.parked && res_detect) begin
        data_job            = symbol;
        data_job_fields.job = JOB_OPEN;
        next.in_payload     = 1'b1;
        next.blocks         = '0;
        next.index          = '0;
        next.row            = '0;
        next.col            = '0;
        next.fade_run       = '0;
      end
    end else begin
      // fade run
      if (item.present) begin
        fade_run = '0;
      end else begin
        fade_run   = state.fade_run + 1'b1;
        data_onset = symbol && state.fade_run == '0;
      end
      next.fade_run = fade_run;
      next.searched = '0;

      // ends, then the payload write
      if (fade_run > FADE_RUN_W'(cfg.fade_limit)) begin
        data_job              = symbol;
        data_job_fields.job   = JOB_CLOSE;
        data_job_fields.cause = END_LOST;
        next.in_payload       = 1'b0;
      end else if (res_detect) begin
        data_job              = symbol;
        data_job_fields.job   = JOB_CLOSE;
        data_job_fields.cause = END_NORMAL;
        next.in_payload       = 1'b0;
      end else if (state.blocks == cfg.max_blocks && state.index == window_last) begin
        data_job              = symbol;
        data_job_fields.job   = JOB_CLOSE;
        data_job_fields.cause = END_NO_POSTAMBLE;
        next.in_payload       = 1'b0;
      end else begin
        dil_we = symbol;
        if (block_end) begin
          data_job            = symbol;
          data_job_fields.job = JOB_BLOCK;
          next.half           = !state.half;
          next.blocks         = state.blocks + 1'b1;
          next.index          = '0;
          next.row            = '0;
          next.col            = '0;
        end else begin
          next.index = state.index + 1'b1;
          if (last_row) begin
            next.row = '0;
            next.col = state.col + 1'b1;
          end else begin
            next.row = state.row + 1'b1;
          end
        end
      end
    end
  end

  assign dil_addr = {item.hdr.ch[CH_IDX_W-1:0], state.half, state.row, state.col};
  always_comb begin
    dil_wdata                    = '0;
    dil_wdata[DIL_FADE_BIT]      = !item.present;
    dil_wdata[DIL_I_LSB+:SOFT_W] = item.soft_i;
    dil_wdata[DIL_Q_LSB+:SOFT_W] = item.soft_q;
  end

  // MARKER SEQUENCE
  // A marker reaches the tail with nothing behind it, so it may hold the tail for several cycles.
  logic mark_start;

  assign mark_start = res_valid && apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_state <= MARK_IDLE;
    end else begin
      case (mark_state)
        MARK_IDLE: begin
          if (mark_start) begin
            mark_state <= MARK_APPLY;
          end
        end
        MARK_APPLY: mark_state <= MARK_LOAD;
        default: begin
          if (load_done) begin
            mark_state <= MARK_IDLE;
          end
        end
      endcase
    end
  end

  // The half survives the marker, so a flushed channel refills the half that holds no queued job. A
  // channel that no marker has made live reads a cleared state, which puts it in half 0 after reset.
  always_ff @(posedge clk) begin
    if (mark_start) begin
      mark_hdr  <= item.hdr;
      mark_half <= state.half;
    end
  end

  // CONTEXT WRITES
  logic   mark_write;
  state_t restart_state;

  always_comb begin
    restart_state      = '0;
    restart_state.half = mark_half;
  end

  assign mark_write  = mark_state == MARK_LOAD && load_done;
  assign marker_done = mark_write;
  assign cfg_we      = mark_write;
  assign cfg_wdata   = load_cfg;
  assign state_we    = symbol || mark_write;
  assign state_ch    = mark_write ? mark_hdr.ch[CH_IDX_W-1:0] : item.hdr.ch[CH_IDX_W-1:0];
  assign state_wdata = mark_write ? restart_state : next;

  // JOBS
  always_comb begin
    job_push = data_job;
    job      = data_job_fields;
    if (mark_start) begin
      job_push  = state.in_payload;
      job.job   = JOB_CLOSE;
      job.cause = END_TRUNCATED;
    end else if (mark_state == MARK_APPLY) begin
      job_push = 1'b1;
      job      = '{hdr: mark_hdr, job: JOB_OPEN, half: 1'b0, rows: '0, cols: '0, cause: END_NORMAL};
    end
  end

  // FEEDBACK
  assign fb_step    = symbol;
  assign fb_restart = mark_write;
  assign fb_ch      = mark_write ? mark_hdr.ch[CH_IDX_W-1:0] : item.hdr.ch[CH_IDX_W-1:0];
  assign fb_burst   = next.in_payload;

  // REPORTS AND EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_valid <= 1'b0;
      fade_onset   <= 1'b0;
    end else begin
      report_valid <= data_report;
      fade_onset   <= data_onset;
    end
  end

  always_ff @(posedge clk) begin
    if (data_report) begin
      report_ch    <= item.hdr.ch;
      report_stamp <= item.hdr.stamp;
    end
    if (data_onset) begin
      fade_ch <= item.hdr.ch;
    end
  end

endmodule

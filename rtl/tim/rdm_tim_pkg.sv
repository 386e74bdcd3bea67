// Context layouts and widths of the timing recovery unit.
package rdm_tim_pkg;
  import rdm_pkg::*;

  // WIDTHS
  localparam int unsigned HIST_LEN = 5;  // samples x(n-1) down to x(n-5)
  localparam int unsigned SQ_W = 30;  // (I^2 + Q^2) >> 2
  localparam int unsigned WAVE_W = 32;  // timing wave rail
  localparam int unsigned TRIG_W = 14;  // COS and SIN entries, 4096 at full scale
  localparam int unsigned SKIP_W = 3;  // samples left before the next symbol
  localparam int unsigned VOTE_W = 11;  // signed vote counter
  localparam int unsigned NSIZE_W = 10;  // loop size N, at most N_MAX
  localparam int unsigned NTRACK_W = 8;
  localparam int unsigned FADE_W = 6;  // fade counter and FADE_STEP
  localparam int unsigned ACQ_W = 3;
  localparam int unsigned SYMCNT_W = 8;  // symbol count, same wrap as the framer's count
  localparam int unsigned HISTORY_W = 8;  // burst states exported by the framer
  localparam int unsigned MU_W = 3;  // tau mod 8, the position within a sample

  // RESTART VALUES
  localparam int unsigned START_SKIP = 7;  // pos = 32 puts symbol 0 at sample 7

  typedef struct packed {
    logic [FADE_W-1:0]   fade_step;
    logic [NSIZE_W-1:0]  n_max;
    logic [NTRACK_W-1:0] n_track;
    logic [ACQ_W-1:0]    acq_step;
  } tim_cfg_t;

  typedef struct packed {
    logic signed [SAMP_W-1:0] i;
    logic signed [SAMP_W-1:0] q;
  } tim_sample_t;

  // Sample history, rewritten by every sample
  typedef struct packed {
    tim_sample_t [HIST_LEN-1:0] hist;     // hist[0] is the previous sample
    logic [1:0]                 phase;    // n mod 4
    logic                       present;  // present of the previous sample
  } tim_hist_ctx_t;

  // Timing wave and loop state, rewritten at the end of the pipeline
  typedef struct packed {
    logic signed [WAVE_W-1:0] w_re;
    logic signed [WAVE_W-1:0] w_im;
    logic [PWR_W-1:0]         pwr;
    logic [TAU_W-1:0]         tau;          // pos mod 32
    logic [SKIP_W-1:0]        skip;
    logic                     track;        // loop mode of the last symbol
    logic signed [VOTE_W-1:0] votes;
    logic [NSIZE_W-1:0]       n_size;
    logic [FADE_W-1:0]        fade_count;
    logic                     sym_present;  // present of the last symbol
    logic [SYMCNT_W-1:0]      sym_count;
    logic                     past_f;       // at least F_DELAY symbols since the restart
    tim_cfg_t                 cfg;
  } tim_loop_ctx_t;

  // Item fields that travel past the context read
  typedef struct packed {
    item_hdr_t          hdr;
    logic               present;
    logic [LEVEL_W-1:0] level;
  } tim_item_t;

  typedef struct packed {
    item_hdr_t               hdr;
    logic signed [ISI_W-1:0] xm_i;
    logic signed [ISI_W-1:0] xm_q;
    logic signed [ISI_W-1:0] xp_i;
    logic signed [ISI_W-1:0] xp_q;
    logic                    present;
    logic [LEVEL_W-1:0]      level;
    logic                    track;
  } tim_sym_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tim_cfg_t timing_cfg(
      sh_timing_t word
  );  // unnamed bits of SH_TIMING are ignored
    tim_cfg_t cfg;
    cfg.acq_step  = word.acq_step;
    cfg.n_track   = word.n_track;
    cfg.n_max     = word.n_max;
    cfg.fade_step = word.fade_step;
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic tim_loop_ctx_t restart_ctx(tim_cfg_t cfg);
    tim_loop_ctx_t ctx;
    ctx        = '0;
    ctx.skip   = SKIP_W'(START_SKIP);
    ctx.n_size = NSIZE_W'(cfg.n_track);
    ctx.cfg    = cfg;
    return ctx;
  endfunction

endpackage

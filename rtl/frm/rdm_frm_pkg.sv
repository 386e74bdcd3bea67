// Framer context, configuration and pipeline types.
package rdm_frm_pkg;
  import rdm_pkg::*;

  // HISTORY AND CORRELATOR
  localparam int unsigned HIST_DEPTH = 32;  // soft symbols kept per channel
  localparam int unsigned HIST_PTR_W = 5;
  localparam int unsigned FILL_W = 6;  // 0..32 valid history symbols
  localparam int unsigned PATTERN_W = 2 * SYNC_MAX;
  localparam int unsigned LEN_W = 6;
  localparam int unsigned THR_W = 5;
  localparam int unsigned CORR_W = 13;  // |C| <= 32 * 64
  localparam int unsigned ABS_W = 13;  // A <= 32 * 128
  localparam int unsigned PROD_W = 18;  // THR * A for any 5-bit THR

  // BLOCK GEOMETRY
  localparam int unsigned HALF_WORDS = 256;  // deinterleaver words per half
  localparam int unsigned DIM_W = 5;  // R and C, 1..16
  localparam int unsigned POS_W = 4;  // row and column counters
  localparam int unsigned INDEX_W = 8;  // symbol index within a block
  localparam int unsigned BLOCKS_W = 6;  // 0..MAX_BLOCKS
  localparam int unsigned WIN_W = 3;
  localparam int unsigned FADE_LIMIT_W = 12;
  localparam int unsigned FADE_RUN_W = 13;  // stops at FADE_LIMIT + 1

  // SHADOW FIELDS
  localparam int unsigned LOAD_WORDS = 7;  // SH_SHAPE to SH_POST_HI

  // Fields the framer keeps from the shadow set
  typedef struct packed {
    logic [DIM_W-1:0]        rows;
    logic [DIM_W-1:0]        cols;
    logic [BLOCKS_W-1:0]     max_blocks;
    logic [LEN_W-1:0]        sync_len;
    logic [THR_W-1:0]        sync_thr;
    logic [LEN_W-1:0]        post_len;
    logic [THR_W-1:0]        post_thr;
    logic [WIN_W-1:0]        post_win;
    logic [FADE_LIMIT_W-1:0] fade_limit;
    logic [PATTERN_W-1:0]    sync_pattern;
    logic [PATTERN_W-1:0]    post_pattern;
  } cfg_t;

  // Part of the set that the tail needs after the correlator
  typedef struct packed {
    logic [DIM_W-1:0]        rows;
    logic [DIM_W-1:0]        cols;
    logic [BLOCKS_W-1:0]     max_blocks;
    logic [LEN_W-1:0]        post_len;
    logic [WIN_W-1:0]        post_win;
    logic [FADE_LIMIT_W-1:0] fade_limit;
  } tail_cfg_t;

  // Burst state of one channel between symbols
  typedef struct packed {
    logic                  in_payload;
    logic                  parked;
    logic                  armed;
    logic                  half;
    logic [BLOCKS_W-1:0]   blocks;
    logic [INDEX_W-1:0]    index;
    logic [POS_W-1:0]      row;
    logic [POS_W-1:0]      col;
    logic [FADE_RUN_W-1:0] fade_run;
    logic [HIST_PTR_W-1:0] searched;    // symbols since the restart or the last close, stops at 31
  } state_t;

  // One item on its way from the context read to the tail
  typedef struct packed {
    item_hdr_t                hdr;
    logic signed [SOFT_W-1:0] soft_i;
    logic signed [SOFT_W-1:0] soft_q;
    logic                     present;
    logic [7:0]               consumed;   // symbol index k, wrapping
    logic                     hist_full;
    logic                     live;       // state written since reset
  } item_t;

  typedef struct packed {
    item_t            item;
    state_t           state;
    tail_cfg_t        cfg;
    logic [THR_W-1:0] thr;
  } desc_t;

  // One job on its way to the decoder
  typedef struct packed {
    item_hdr_t  hdr;
    job_e       job;
    logic       half;
    logic [4:0] rows;
    logic [4:0] cols;
    end_cause_e cause;
  } job_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic tail_cfg_t tail_fields(cfg_t cfg);  // the correlator fields stay behind
    // verilator lint_on UNUSEDSIGNAL
    tail_cfg_t fields;
    fields.rows       = cfg.rows;
    fields.cols       = cfg.cols;
    fields.max_blocks = cfg.max_blocks;
    fields.post_len   = cfg.post_len;
    fields.post_win   = cfg.post_win;
    fields.fade_limit = cfg.fade_limit;
    return fields;
  endfunction

endpackage

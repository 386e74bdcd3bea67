// Shared widths, field types and constants of the demodulator.
package rdm_pkg;

  // BUILD LIMITS
  localparam int unsigned CH_W = 6;  // channel number, both builds
  localparam int unsigned MAX_CH = 48;
  localparam int unsigned STAMP_W = 16;  // sample stamp carried by items
  localparam int unsigned COUNT_W = 32;  // free-running sample counter

  // DATAPATH WIDTHS
  localparam int unsigned IN_W = 16;  // s_axis I and Q
  localparam int unsigned MIX_W = 18;  // mixer output
  localparam int unsigned CIC_W = 30;  // CIC integrators and combs
  localparam int unsigned SAMP_W = 16;  // CIC output, FIR delay line, 4-sps sample
  localparam int unsigned COEF_W = 18;  // FIR tap
  localparam int unsigned FIR_ACC_W = 42;  // 256 full-scale products need more than 40
  localparam int unsigned PWR_W = 32;  // radiometer state and thresholds
  localparam int unsigned LEVEL_W = 5;  // level exponent floor(log2 p)
  localparam int unsigned ISI_W = 18;  // interpolated ISI-free points
  localparam int unsigned SOFT_W = 7;  // soft rail, symmetric saturation
  localparam int unsigned TAU_W = 5;  // timing phase in 1/32 symbol
  localparam int unsigned BM_W = 10;  // branch metric
  localparam int unsigned PM_W = 20;  // path metric
  localparam int unsigned DIL_W = 16;  // deinterleaver word {fade, I, Q, zero}
  localparam int unsigned DIL_FADE_BIT = 15;
  localparam int unsigned DIL_I_LSB = 8;
  localparam int unsigned DIL_Q_LSB = 1;

  // CHANNELIZER CONSTANTS
  localparam int unsigned CIC_ORDER = 4;
  localparam int unsigned CIC_DECIM = 8;
  localparam int unsigned CIC_SHIFT = 14;
  localparam int unsigned FIR_TAPS = 256;  // longest filter, 32 taps per unit of decimation
  localparam int unsigned FIR_TAP_W = 8;  // tap index in a coefficient bank
  localparam int unsigned FIR_LANES = 4;  // taps per beat
  localparam int unsigned FIR_SHIFT = 17;
  localparam int unsigned NUM_BANKS = 8;
  localparam int unsigned BANK_W = 3;
  localparam int unsigned CORDIC_ITER = 16;

  // RECEIVER CONSTANTS
  localparam int unsigned RAD_K = 4;  // radiometer leak shift
  localparam int unsigned TW_K = 5;  // timing wave and power average leak shift
  localparam int unsigned VOTE_SHIFT = 3;  // vote only when |W|1 >= P >> VOTE_SHIFT
  localparam int unsigned DOP_K = 6;  // Doppler average leak shift
  localparam int unsigned NORM_C = 1;  // soft normalization offset
  localparam int unsigned DET_PRE_W = 12;  // saturated width before residual rotation
  localparam int unsigned F_DELAY = 4;  // burst-state feedback delay in symbols
  localparam int unsigned D_APPLY = 128;  // injection delay after the park symbol, samples
  localparam int unsigned PAGE_WORDS = 16;
  localparam int unsigned SYNC_MAX = 32;
  localparam int unsigned POST_WIN_MAX = 4;
  localparam int unsigned MAX_BLOCKS_MAX = 32;

  // SHADOW SET WORD INDICES
  localparam int unsigned SHADOW_WORDS = 16;
  localparam int unsigned SH_CTRL = 0;
  localparam int unsigned SH_FREQ = 1;
  localparam int unsigned SH_DET_THR = 2;
  localparam int unsigned SH_FADE_THR = 3;
  localparam int unsigned SH_TIMING = 4;
  localparam int unsigned SH_SHAPE = 5;
  localparam int unsigned SH_SYNC_CFG = 6;
  localparam int unsigned SH_POST_CFG = 7;
  localparam int unsigned SH_SYNC_LO = 8;
  localparam int unsigned SH_SYNC_HI = 9;
  localparam int unsigned SH_POST_LO = 10;
  localparam int unsigned SH_POST_HI = 11;

  // SYMBOL RATE
  typedef enum logic [1:0] {
    RATE_2400 = 2'd0,
    RATE_4800 = 2'd1,
    RATE_9600 = 2'd2
  } rate_e;

  // ITEM KIND ON EVERY LINK
  typedef enum logic {
    KIND_DATA  = 1'b0,
    KIND_APPLY = 1'b1
  } kind_e;

  typedef struct packed {
    logic [CH_W-1:0]    ch;
    kind_e              kind;
    logic               flush;  // APPLY only: the marker comes from a flush
    logic [STAMP_W-1:0] stamp;
  } item_hdr_t;

  // FRM TO DEC JOBS
  typedef enum logic [1:0] {
    JOB_OPEN  = 2'd0,
    JOB_BLOCK = 2'd1,
    JOB_CLOSE = 2'd2
  } job_e;

  // DEC TO OUT ITEMS
  typedef enum logic [1:0] {
    OITEM_OPEN  = 2'd0,
    OITEM_PAY   = 2'd1,
    OITEM_CLOSE = 2'd2
  } oitem_e;

  // END CAUSES
  typedef enum logic [1:0] {
    END_NORMAL       = 2'd0,
    END_NO_POSTAMBLE = 2'd1,
    END_LOST         = 2'd2,
    END_TRUNCATED    = 2'd3
  } end_cause_e;

  // APPLY HANDSHAKE
  typedef enum logic [1:0] {
    AP_IDLE        = 2'd0,
    AP_WAIT_IDLE   = 2'd1,
    AP_WAIT_INJECT = 2'd2,
    AP_IN_FLIGHT   = 2'd3
  } apply_state_e;

  // REGISTER AND SHADOW WORD LAYOUTS
  localparam int unsigned REG_W = 32;  // APB and shadow word

  typedef struct packed {
    logic [21:0]     reserved_31_10;
    logic            flush;
    logic            commit;
    logic [1:0]      reserved_7_6;
    logic [CH_W-1:0] ch;
  } reg_command_t;

  typedef struct packed {
    logic [15:0] pool_pages;
    logic [7:0]  rate_budget;
    logic [7:0]  channels;
  } reg_build_t;

  typedef struct packed {
    logic [20:0]       reserved_31_11;
    logic [BANK_W-1:0] bank;
    logic              reserved_7;
    rate_e             rate;
    logic              enable;
    logic [1:0]        reserved_3_2;
    apply_state_e      state;
  } reg_state_t;

  typedef struct packed {
    logic [5:0] reserved_31_26;
    logic [9:0] held;
    logic [5:0] reserved_15_10;
    logic [9:0] quota;
  } reg_quota_t;

  typedef struct packed {
    logic [24:0]       reserved_31_7;
    logic [BANK_W-1:0] bank;
    logic              reserved_3;
    rate_e             rate;
    logic              enable;
  } sh_ctrl_t;

  typedef struct packed {
    logic [5:0] fade_step;
    logic [9:0] n_max;
    logic [7:0] n_track;
    logic [4:0] reserved_7_3;
    logic [2:0] acq_step;
  } sh_timing_t;

  typedef struct packed {
    logic [9:0] reserved_31_22;
    logic [5:0] max_blocks;
    logic [2:0] reserved_15_13;
    logic [4:0] cols;
    logic [2:0] reserved_7_5;
    logic [4:0] rows;
  } sh_shape_t;

  typedef struct packed {
    logic [18:0] reserved_31_13;
    logic [4:0]  sync_thr;
    logic [1:0]  reserved_7_6;
    logic [5:0]  sync_len;
  } sh_sync_cfg_t;

  typedef struct packed {
    logic [11:0] fade_limit;
    logic        reserved_19;
    logic [2:0]  post_win;
    logic [2:0]  reserved_15_13;
    logic [4:0]  post_thr;
    logic [1:0]  reserved_7_6;
    logic [5:0]  post_len;
  } sh_post_cfg_t;

  // INTERRUPT CAUSES
  localparam int unsigned IRQ_APPLY_DONE = 0;
  localparam int unsigned IRQ_COMMIT_REFUSED = 1;
  localparam int unsigned IRQ_BURST_DROPPED = 2;
  localparam int unsigned IRQ_INPUT_OVERRUN = 3;
  localparam int unsigned IRQ_INTERNAL_OVERFLOW = 4;
  localparam int unsigned IRQ_W = 5;

  // OUTPUT STREAM
  localparam int unsigned TUSER_W = 13;

  typedef struct packed {
    logic [2:0]      quality;
    logic            fade;
    logic            truncated;
    logic            last;
    logic            start;
    logic [CH_W-1:0] ch;
  } tuser_t;

  typedef struct packed {
    logic [6:0]      reserved_31_25;
    logic            dropped;
    end_cause_e      cause;
    logic [CH_W-1:0] ch;
    logic [15:0]     bits;
  } status_word_t;

  // Page pool word: a payload word with its fade tag and quality
  typedef struct packed {
    logic [2:0]  quality;
    logic        fade;
    logic [31:0] data;
  } pool_word_t;

  function automatic int unsigned rate_units(rate_e rate);
    case (rate)
      RATE_2400: return 1;
      RATE_4800: return 2;
      default:   return 4;
    endcase
  endfunction

endpackage

// Apply states, register words and register layouts of the random-access control unit.
package rdm_ra_ctrl_pkg;
  import rdm_pkg::*;
  import rdm_ra_pkg::*;

  // APPLY STATES
  typedef enum logic [1:0] {
    RAP_IDLE     = 2'd0,
    RAP_PENDING  = 2'd1,
    RAP_DRAINING = 2'd2
  } ra_apply_state_e;

  localparam int unsigned PAGE_CNT_W = 10;  // pool page counts of rdm_out
  localparam int unsigned BOUND_W = 26;  // SIC bound in cycles, largest field values included
  localparam int unsigned PERIOD_W = 28;  // frame period in cycles, largest field values included
  localparam int unsigned SETTLE_CYCLES = 3;  // after an apply, before seq.busy is trusted
  localparam int unsigned INJECT_DELAY = 128;  // input samples from a frame's last to a marker
  localparam int unsigned MATCH_W = 8;  // low stamp bits compared for a marker, > log2(INJECT_DELAY)

  // GLOBAL REGISTER WORDS
  localparam logic [2:0] RG_ID = 3'd0;
  localparam logic [2:0] RG_BUILD = 3'd1;
  localparam logic [2:0] RG_IRQ_STATUS = 3'd2;
  localparam logic [2:0] RG_IRQ_ENABLE = 3'd3;
  localparam logic [2:0] RG_SAMPLE_COUNT = 3'd4;
  localparam logic [2:0] RG_COMMAND = 3'd5;
  localparam logic [2:0] RG_PAGES_USED = 3'd6;
  localparam logic [2:0] RG_OVERRUN_COUNT = 3'd7;

  // CARRIER REGISTER WORDS
  localparam int unsigned CAR_WORD_W = 6;
  localparam logic [CAR_WORD_W-1:0] RC_STATE = 6'h10;
  localparam logic [CAR_WORD_W-1:0] RC_QUOTA = 6'h11;
  localparam logic [CAR_WORD_W-1:0] RC_LAST_FRAME = 6'h12;
  localparam logic [CAR_WORD_W-1:0] RC_LAST_COUNTS = 6'h13;
  localparam logic [CAR_WORD_W-1:0] RC_FIRST_COUNTER = 6'h14;
  localparam logic [CAR_WORD_W-1:0] RC_BOUND = 6'h1D;

  // PER-CARRIER COUNTERS, IN REGISTER ORDER
  localparam int unsigned CNT_FRAMES = 0;
  localparam int unsigned CNT_FRAMES_DROPPED = 1;
  localparam int unsigned CNT_CANDIDATES = 2;
  localparam int unsigned CNT_BURSTS = 3;
  localparam int unsigned CNT_ERRORS = 4;
  localparam int unsigned CNT_DUPLICATES = 5;
  localparam int unsigned CNT_CANCELLATIONS = 6;
  localparam int unsigned CNT_SINK_DROPS = 7;
  localparam int unsigned CNT_SATURATIONS = 8;
  localparam int unsigned NUM_COUNTERS = 9;

  // REGISTER LAYOUTS
  typedef struct packed {
    logic [15:0] pool_pages;
    logic [7:0]  banks;
    logic [7:0]  carriers;
  } ra_reg_build_t;

  typedef struct packed {
    logic [21:0]      reserved_31_10;
    logic             flush;
    logic             commit;
    logic [5:0]       reserved_7_2;
    logic [CAR_W-1:0] car;
  } ra_reg_command_t;

  typedef struct packed {
    logic [17:0]          reserved_31_14;
    logic                 in_sic;
    logic                 collecting;
    logic [1:0]           reserved_11_10;
    logic [RA_BANK_W-1:0] bank;
    logic                 reserved_7;
    rate_e                rate;
    logic                 enable;
    logic                 reserved_3;
    logic                 marker;
    ra_apply_state_e      state;
  } ra_reg_state_t;

  typedef struct packed {
    logic [5:0]            reserved_31_26;
    logic [PAGE_CNT_W-1:0] held;
    logic [5:0]            reserved_15_10;
    logic [PAGE_CNT_W-1:0] quota;
  } ra_reg_quota_t;

  typedef struct packed {
    logic [3:0]             reserved_31_28;
    logic [IMAX_W-1:0]      passes;
    logic [4:0]             reserved_23_19;
    frame_status_e          status;
    logic [FRAME_NUM_W-1:0] number;
  } ra_reg_last_frame_t;

  typedef struct packed {
    logic [7:0] duplicates;
    logic [7:0] errors;
    logic [7:0] decodes;
    logic [7:0] candidates;
  } ra_reg_last_counts_t;

  typedef struct packed {
    logic [7:0]          reserved_31_24;
    logic [OFFSET_W-1:0] offset;
  } ra_reg_offset_t;

endpackage

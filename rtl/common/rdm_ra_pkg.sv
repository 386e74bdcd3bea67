// Shared widths, field types and constants of the random-access demodulator.
package rdm_ra_pkg;
  import rdm_pkg::*;

  // BUILD LIMITS
  localparam int unsigned MAX_CAR = 4;
  localparam int unsigned CAR_W = 2;  // carrier number, both builds
  localparam int unsigned RA_BANKS_MAX = 4;  // coefficient banks of the large build
  localparam int unsigned RA_BANK_W = 2;

  // FRAME STORE
  localparam int unsigned FS_DEPTH = 8192;  // samples a bank
  localparam int unsigned FS_ADDR_W = 13;
  localparam int unsigned FS_SADDR_W = 15;  // signed SIC address, reads outside the frame give 0
  localparam int unsigned FS_W = 12;  // stored I and Q
  localparam int unsigned FS_WORD_W = 2 * FS_W;  // [11:0] I, [23:12] Q
  localparam int unsigned FS_RD_LAT = 2;  // SIC read data two cycles after the address

  // FRAME GEOMETRY
  localparam int unsigned NS_MIN = 2;
  localparam int unsigned NS_MAX = 16;
  localparam int unsigned NS_W = 5;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned LS_MIN = 48;
  localparam int unsigned LS_MAX = 128;
  localparam int unsigned LS_W = 8;
  localparam int unsigned FRAME_SYM_MAX = 2048;
  localparam int unsigned G_MAX = 8;
  localparam int unsigned G_W = 4;
  localparam int unsigned RA_SYNC_MIN = 16;
  localparam int unsigned RA_SYNC_MAX = 32;
  localparam int unsigned RA_SYNC_LEN_W = 6;
  localparam int unsigned RC_MIN = 18;  // header and CRC need 32 payload bits
  localparam int unsigned RC_MAX = 112;  // L_S - L_sync at the largest slot
  localparam int unsigned IMAX_MAX = 8;
  localparam int unsigned IMAX_W = 4;
  localparam int unsigned SEG_MIN = 3;
  localparam int unsigned SEG_MAX = 7;
  localparam int unsigned SEG_W = 3;
  localparam int unsigned OFFSET_W = 24;  // frame offset in input samples
  localparam int unsigned SHIFT_W = 4;  // storage shift
  localparam int unsigned FRAME_NUM_W = 16;
  localparam int unsigned PULSE_HALF = 4;  // symbols each side of the pulse peak in every table
  localparam int unsigned RA_SPS = 4;  // stored samples a symbol

  // BURST
  localparam int unsigned PAYLOAD_MAX = 2 * (RC_MAX - 2);  // 220 payload bits
  localparam int unsigned PAYLOAD_W = 256;  // burst bit store
  localparam int unsigned HEADER_W = 16;
  localparam int unsigned CRC_W = 16;
  localparam logic [CRC_W-1:0] CRC_POLY = 16'h1021;
  localparam logic [CRC_W-1:0] CRC_INIT = 16'hFFFF;
  localparam int unsigned RESOLVED_MAX = 32;  // resolved table entries a frame
  localparam int unsigned INFO_WORDS = 2;  // words ahead of the payload in every packet

  // ESTIMATES
  localparam int unsigned POS_FRAC_W = 6;  // 1/64 symbol
  localparam int unsigned POS_W = 18;  // burst start from the frame start, 1/64 symbol
  localparam int unsigned FREQ_W = 16;  // offset, 2^-16 cycle a symbol, signed
  localparam int unsigned METRIC_W = 16;

  typedef struct packed {
    logic [METRIC_W-1:0]      metric;
    logic signed [FREQ_W-1:0] freq;
    logic [POS_W-1:0]         pos;     // first symbol peak, 1/64 symbol from the frame start
  } cand_t;

  // HEADER
  typedef struct packed {
    logic [3:0]        reserved_15_12;
    logic [SLOT_W-1:0] slot_hi;
    logic [SLOT_W-1:0] slot_lo;
    logic [1:0]        reserved_3_2;
    logic [1:0]        replicas;
  } ra_header_t;

  // OUTCOMES
  typedef enum logic [2:0] {
    FST_DONE    = 3'd0,  // no dirty slot left
    FST_CAPPED  = 3'd1,  // I_MAX passes ended with a dirty slot
    FST_FLUSHED = 3'd2,  // a flush ended SIC after its current step
    FST_CUT     = 3'd3,  // a flush dropped the frame in collection
    FST_DROPPED = 3'd4,  // the other bank was still held
    FST_SHORT   = 3'd5,  // the next start fell inside the frame
    FST_RETUNE  = 3'd6   // first frame after a channelizer change
  } frame_status_e;

  typedef enum logic [1:0] {
    ACC_OK     = 2'd0,
    ACC_CRC    = 2'd1,
    ACC_HEADER = 2'd2,
    ACC_DUP    = 2'd3
  } acc_outcome_e;

  // CONFIGURATION OF A CARRIER
  typedef struct packed {
    logic                     enable;
    rate_e                    rate;
    logic [RA_BANK_W-1:0]     bank;
    logic [7:0]               quota;      // output pool pages
    logic [31:0]              freq;
    logic [NS_W-1:0]          num_slots;
    logic [LS_W-1:0]          slot_len;
    logic [G_W-1:0]           guard;
    logic [IMAX_W-1:0]        i_max;
    logic [OFFSET_W-1:0]      offset;
    logic [4:0]               rows;
    logic [4:0]               cols;
    logic [1:0]               replicas;
    logic [SEG_W-1:0]         seg;
    logic [RA_SYNC_LEN_W-1:0] sync_len;
    logic [7:0]               det_thr;    // 1/256
    logic [SHIFT_W-1:0]       shift;
    logic [63:0]              sync;       // symbol i in [2i+1:2i], sent as m = 2q
  } ra_cfg_t;

  // REGISTER MAP
  localparam logic [31:0] RA_ID = 32'h5244_5241;
  localparam int unsigned RA_CAR_BASE = 'h4000;
  localparam int unsigned RA_CAR_STRIDE = 'h100;
  localparam int unsigned RA_COEF_BASE = 'h1000;

  localparam int unsigned RA_SHADOW_WORDS = 8;
  localparam int unsigned RSH_CTRL = 0;
  localparam int unsigned RSH_FREQ = 1;
  localparam int unsigned RSH_FRAME = 2;
  localparam int unsigned RSH_OFFSET = 3;
  localparam int unsigned RSH_BURST = 4;
  localparam int unsigned RSH_SYNC_CFG = 5;
  localparam int unsigned RSH_SYNC_LO = 6;
  localparam int unsigned RSH_SYNC_HI = 7;

  typedef struct packed {
    logic [15:0]          reserved_31_16;
    logic [7:0]           quota;           // output pool pages
    logic [1:0]           reserved_7_6;
    logic [RA_BANK_W-1:0] bank;
    logic                 reserved_3;
    rate_e                rate;
    logic                 enable;
  } rsh_ctrl_t;

  typedef struct packed {
    logic [3:0]        reserved_31_28;
    logic [IMAX_W-1:0] i_max;
    logic [3:0]        reserved_23_20;
    logic [G_W-1:0]    guard;
    logic [LS_W-1:0]   slot_len;
    logic [2:0]        reserved_7_5;
    logic [NS_W-1:0]   num_slots;
  } rsh_frame_t;

  typedef struct packed {
    logic [4:0]       reserved_31_27;
    logic [SEG_W-1:0] seg;
    logic [5:0]       reserved_23_18;
    logic [1:0]       replicas;
    logic [2:0]       reserved_15_13;
    logic [4:0]       cols;
    logic [2:0]       reserved_7_5;
    logic [4:0]       rows;
  } rsh_burst_t;

  typedef struct packed {
    logic [11:0]              reserved_31_20;
    logic [SHIFT_W-1:0]       shift;
    logic [7:0]               det_thr;
    logic [1:0]               reserved_7_6;
    logic [RA_SYNC_LEN_W-1:0] sync_len;
  } rsh_sync_cfg_t;

  // INTERRUPT CAUSES
  localparam int unsigned RA_IRQ_FRAME_DONE = 0;
  localparam int unsigned RA_IRQ_COMMIT_REFUSED = 1;
  localparam int unsigned RA_IRQ_BURST_DROPPED = 2;
  localparam int unsigned RA_IRQ_FRAME_DROPPED = 3;
  localparam int unsigned RA_IRQ_INPUT_OVERRUN = 4;
  localparam int unsigned RA_IRQ_INTERNAL_OVERFLOW = 5;
  localparam int unsigned RA_IRQ_SATURATION = 6;
  localparam int unsigned RA_IRQ_W = 7;

  // STEP BUDGETS
  // Worst-case cycles of each part of a slot visit, linear in L_S (symbols) and R·C. Every unit
  // must finish within its budget; admission and the minimum sample spacing are derived from them.
  localparam int unsigned T_DET_PER_LS = 8;
  localparam int unsigned T_DET_BASE = 1024;
  localparam int unsigned T_DEM_PER_LS = 8;
  localparam int unsigned T_DEM_BASE = 512;
  localparam int unsigned T_DEC_PER_RC = 3;
  localparam int unsigned T_DEC_BASE = 256;
  localparam int unsigned T_ACC_PER_RC = 1;
  localparam int unsigned T_ACC_BASE = 128;
  localparam int unsigned T_CAN_PER_LS = 40;
  localparam int unsigned T_CAN_BASE = 2048;
  localparam int unsigned T_SEQ_BASE = 256;
  localparam int unsigned CAND_MAX = 2;

  function automatic int unsigned step_cycles(int unsigned slot_len, int unsigned rc);
    return T_DET_PER_LS * slot_len + T_DET_BASE + T_SEQ_BASE +
        CAND_MAX * (T_DEM_PER_LS * slot_len + T_DEM_BASE + T_DEC_PER_RC * rc + T_DEC_BASE +
                    T_ACC_PER_RC * rc + T_ACC_BASE + T_CAN_PER_LS * slot_len + T_CAN_BASE);
  endfunction

  localparam int unsigned S_MAX = step_cycles(LS_MAX, RC_MAX);

endpackage

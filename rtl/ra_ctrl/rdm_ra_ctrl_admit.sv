// Admission pipeline of a command: set checks, SIC bound against the frame period, pool sum.
module rdm_ra_ctrl_admit #(
    parameter  int unsigned NUM_CAR    = 4,
    parameter  int unsigned RA_BANKS   = 4,
    parameter  int unsigned POOL_PAGES = 128,
    localparam int unsigned IDX_W      = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1
) (
    input logic clk,
    input logic rst_n,

    // command in the first cycle of its access phase
    input logic             start,
    input logic [IDX_W-1:0] start_car,
    input logic             start_flush,

    input rdm_ra_pkg::ra_cfg_t                                                shadow      [NUM_CAR],
    input rdm_ra_ctrl_pkg::ra_apply_state_e                                   state       [NUM_CAR],
    input rdm_ra_pkg::ra_cfg_t                                                active      [NUM_CAR],
    input logic                             [   rdm_ra_ctrl_pkg::BOUND_W-1:0] active_bound[NUM_CAR],
    input logic                             [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] in_force    [NUM_CAR],
    input logic                             [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] prev_force  [NUM_CAR],
    input logic                             [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] held        [NUM_CAR],

    output logic                                   done,       // five cycles after start
    output logic                                   ok,
    output logic [   rdm_ra_ctrl_pkg::BOUND_W-1:0] bound,
    output logic [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] pages_used
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_ctrl_pkg::*;

  localparam int unsigned SYM_W = NS_W + LS_W;  // N_S·L_S
  localparam int unsigned RC_W = 10;  // R·C of 5-bit fields
  localparam int unsigned STEP_W = 18;
  localparam int unsigned FIT_W = RC_W + 1;  // L_sync + 2·G + R·C
  localparam int unsigned NS_STEP_W = STEP_W + NS_W;
  localparam int unsigned SYM_IN_W = SYM_W + 8;  // input samples a frame
  localparam int unsigned SUM_W = PAGE_CNT_W + 3;
  localparam int unsigned STEP_CONST = T_DET_BASE + T_SEQ_BASE +
      CAND_MAX * (T_DEM_BASE + T_DEC_BASE + T_ACC_BASE + T_CAN_BASE) + (NUM_CAR - 1) * S_MAX;
  localparam int unsigned STEP_PER_LS = T_DET_PER_LS + CAND_MAX * (T_DEM_PER_LS + T_CAN_PER_LS);
  localparam int unsigned STEP_PER_RC = CAND_MAX * (T_DEC_PER_RC + T_ACC_PER_RC);

  function automatic logic [PAGE_CNT_W-1:0] quota_of(logic enable, logic [7:0] quota);
    return enable ? PAGE_CNT_W'(quota) : '0;
  endfunction

  function automatic logic [PAGE_CNT_W-1:0] page_max(logic [PAGE_CNT_W-1:0] a,
                                                     logic [PAGE_CNT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // The step constants are written out as shifts below.
  if (STEP_PER_LS != 104 || STEP_PER_RC != 8) begin : g_step_check
    $error("rdm_ra_ctrl_admit: step budgets changed, the shift terms must follow");
  end

  // STAGE VALIDS
  logic [      4:0] stage;
  logic [IDX_W-1:0] cand_car;
  logic             cand_flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '0;
    end else begin
      stage <= {stage[3:0], start};
    end
    if (start) begin
      cand_car   <= start_car;
      cand_flush <= start_flush;
    end
  end

  // STAGE 1: PRODUCTS OF FIELDS AND RANGE CHECKS
  // verilator lint_off UNUSEDSIGNAL
  ra_cfg_t              set;  // the datapath fields are not checked
  // verilator lint_on UNUSEDSIGNAL
  logic                 s1_enable;
  logic                 s1_range_ok;
  logic    [ SYM_W-1:0] s1_sym;
  logic    [  RC_W-1:0] s1_rc;
  logic    [STEP_W-1:0] s1_ls_term;
  logic    [       6:0] s1_fit_need;  // L_sync + 2·G
  logic    [  LS_W-1:0] s1_ls;
  logic    [  NS_W-1:0] s1_ns;
  logic    [IMAX_W-1:0] s1_imax;
  rate_e                s1_rate;
  logic    [       7:0] s1_quota;

  logic               cand_enable;
  logic [BOUND_W-1:0] cand_bound;

  always_comb begin
    set         = '0;
    cand_enable = 1'b0;
    cand_bound  = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      if (cand_car == IDX_W'(car)) begin
        set         = shadow[car];
        cand_enable = active[car].enable;
        cand_bound  = active_bound[car];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage[0]) begin
      s1_enable <= set.enable;
      s1_sym <= SYM_W'(set.num_slots) * SYM_W'(set.slot_len);
      s1_rc <= RC_W'(set.rows) * RC_W'(set.cols);
      s1_ls_term  <= (STEP_W'(set.slot_len) << 6) + (STEP_W'(set.slot_len) << 5) +
                     (STEP_W'(set.slot_len) << 3);
      s1_fit_need <= 7'(set.sync_len) + (7'(set.guard) << 1);
      s1_ls <= set.slot_len;
      s1_ns <= set.num_slots;
      s1_imax <= set.i_max;
      s1_rate <= set.rate;
      s1_quota <= set.quota;
      s1_range_ok <= (2'(set.rate) != 2'd3) && (32'(set.bank) < RA_BANKS) &&
                     (set.num_slots >= NS_W'(NS_MIN)) && (set.num_slots <= NS_W'(NS_MAX)) &&
                     (set.slot_len >= LS_W'(LS_MIN)) && (set.slot_len <= LS_W'(LS_MAX)) &&
                     (set.guard <= G_W'(G_MAX)) &&
                     (set.sync_len >= RA_SYNC_LEN_W'(RA_SYNC_MIN)) &&
                     (set.sync_len <= RA_SYNC_LEN_W'(RA_SYNC_MAX)) &&
                     (set.rows >= 5'd1) && (set.rows <= 5'd16) &&
                     (set.cols >= 5'd1) && (set.cols <= 5'd16) &&
                     (set.replicas inside {2'd1, 2'd2}) &&
                     (set.i_max >= IMAX_W'(1)) && (set.i_max <= IMAX_W'(IMAX_MAX)) &&
                     (set.seg >= SEG_W'(SEG_MIN));  // a 3-bit SEG cannot pass SEG_MAX
    end
  end

  // STAGE 2: STEP CYCLES, FRAME SAMPLES, GEOMETRY AND CHARGES
  logic [SYM_IN_W-1:0] sym_in;
  logic [         7:0] min_pages;
  logic [    RC_W-1:0] payload_words;  // ceil((R·C − 2) / 16) for R·C ≥ 2

  always_comb begin
    case (s1_rate)
      RATE_2400: sym_in = SYM_IN_W'(s1_sym) << 8;
      RATE_4800: sym_in = SYM_IN_W'(s1_sym) << 7;
      default:   sym_in = SYM_IN_W'(s1_sym) << 6;
    endcase
  end

  assign payload_words = (s1_rc + RC_W'(13)) >> 4;
  assign min_pages     = 8'((payload_words + RC_W'(3 + 15)) >> 4);

  logic                  s2_enable;
  logic                  s2_ok;
  logic [    STEP_W-1:0] s2_step;
  logic [  SYM_IN_W-1:0] s2_sym_in;
  logic [  PERIOD_W-1:0] s2_period_part;
  logic [      NS_W-1:0] s2_ns;
  logic [    IMAX_W-1:0] s2_imax;
  logic [PAGE_CNT_W-1:0] charge         [NUM_CAR];

  always_ff @(posedge clk) begin
    if (stage[1]) begin
      s2_enable <= s1_enable;
      s2_step <= s1_ls_term + (STEP_W'(s1_rc) << 3) + STEP_W'(STEP_CONST);
      s2_sym_in <= sym_in;
      s2_period_part <= (PERIOD_W'(sym_in) << 6) + (PERIOD_W'(sym_in) << 5);
      s2_ns <= s1_ns;
      s2_imax <= s1_imax;
      s2_ok          <= s1_range_ok && (s1_sym <= SYM_W'(FRAME_SYM_MAX)) &&
                        (s1_rc >= RC_W'(RC_MIN)) &&
                        (FIT_W'(s1_fit_need) + FIT_W'(s1_rc) <= FIT_W'(s1_ls)) && (s1_quota >= min_pages);
      for (int car = 0; car < NUM_CAR; car++) begin
        charge[car] <= page_max(in_force[car], held[car]);
        if (IDX_W'(car) == cand_car || state[car] == RAP_PENDING) begin
          charge[car] <= page_max(page_max(in_force[car], held[car]),
                                  quota_of(shadow[car].enable, shadow[car].quota));
        end
      end
    end
  end

  // STAGE 3: SLOT BOUND, PERIOD, POOL SUM
  logic                 s3_enable;
  logic                 s3_ok;
  logic [NS_STEP_W-1:0] s3_ns_step;
  logic [ PERIOD_W-1:0] s3_period;
  logic [   IMAX_W-1:0] s3_imax;
  logic [    SUM_W-1:0] s3_pool;
  logic [    SUM_W-1:0] pool_sum;

  always_comb begin
    pool_sum = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      pool_sum = pool_sum + SUM_W'(charge[car]);
    end
  end

  always_ff @(posedge clk) begin
    if (stage[2]) begin
      s3_enable  <= s2_enable;
      s3_ok      <= s2_ok;
      s3_ns_step <= NS_STEP_W'(s2_ns) * NS_STEP_W'(s2_step);
      s3_period  <= s2_period_part + (PERIOD_W'(s2_sym_in) << 2);
      s3_imax    <= s2_imax;
      s3_pool    <= pool_sum;
    end
  end

  // STAGE 4: FRAME BOUND
  logic                s4_enable;
  logic                s4_ok;
  logic [ BOUND_W-1:0] s4_bound;
  logic [PERIOD_W-1:0] s4_period;

  always_ff @(posedge clk) begin
    if (stage[3]) begin
      s4_enable <= s3_enable;
      s4_ok     <= s3_ok && (32'(s3_pool) <= POOL_PAGES);
      s4_bound  <= BOUND_W'(s3_imax * BOUND_W'(s3_ns_step));
      s4_period <= s3_period;
    end
  end

  // DECISION
  logic own_ok;
  logic old_ok;

  assign own_ok = PERIOD_W'(s4_bound) <= s4_period;
  assign old_ok = cand_flush || !cand_enable || (PERIOD_W'(cand_bound) <= s4_period);
  assign done = stage[4];
  assign ok = !s4_enable || (s4_ok && own_ok && old_ok);
  assign bound = s4_bound;

  // POOL PAGES CHARGED
  // The charge is the largest of four terms, the active quota and the previous one making up
  // in_force. All six comparisons run side by side, because a chain of maxima ahead of the sum
  // does not fit the cycle.
  function automatic logic [PAGE_CNT_W-1:0] page_max4(
      logic [PAGE_CNT_W-1:0] a, logic [PAGE_CNT_W-1:0] b, logic [PAGE_CNT_W-1:0] c,
      logic [PAGE_CNT_W-1:0] d);
    logic a_b;
    logic a_c;
    logic a_d;
    logic b_c;
    logic b_d;
    logic c_d;
    a_b = a >= b;
    a_c = a >= c;
    a_d = a >= d;
    b_c = b >= c;
    b_d = b >= d;
    c_d = c >= d;
    if (a_b && a_c && a_d) return a;
    if (b_c && b_d) return b;
    if (c_d) return c;
    return d;
  endfunction

  logic [SUM_W-1:0] used_sum;

  always_comb begin
    used_sum = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      used_sum = used_sum + SUM_W'(page_max4(
        quota_of(
          active[car].enable, active[car].quota
        ),
        prev_force[car],
        held[car],
        (state[car] == RAP_PENDING) ? quota_of(
          shadow[car].enable, shadow[car].quota) : '0
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pages_used <= '0;
    end else begin
      pages_used <= PAGE_CNT_W'(used_sum);
    end
  end

endmodule

// Control unit of the random-access demodulator: registers, shadow sets, apply, admission, counters.
module rdm_ra_ctrl #(
    parameter int unsigned NUM_CAR    = 4,
    parameter int unsigned POOL_WORDS = 2048,
    parameter int unsigned RA_BANKS   = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         psel,
    input  logic                         penable,
    input  logic                         pwrite,
    input  logic                  [15:0] paddr,
    input  logic                  [31:0] pwdata,
    input  logic                  [ 3:0] pstrb,
    // verilator lint_off UNUSEDSIGNAL
    input  logic                  [ 2:0] pprot,              // protection is not checked
    // verilator lint_on UNUSEDSIGNAL
    output logic                  [31:0] prdata,
    output logic                         pready,
    output logic                         pslverr,
    output logic                         irq,
    input  logic                         s_axis_tuser_mark,
           rdm_sched_if.ctrl             sched,
           rdm_coef_if.host              coef,
           rdm_out_ctl_if.ctrl           out_ctl,
           rdm_overflow_if.ctrl          overflow,
           rdm_ra_mark_if.ctrl           mark,
           rdm_ra_cfg_if.ctrl            cfg,
           rdm_ra_seq_ctl_if.ctrl        seq,
           rdm_ra_evt_if.ctrl            evt
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_ctrl_pkg::*;

  localparam int unsigned IDX_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1;
  localparam int unsigned POOL_PAGES = POOL_WORDS / PAGE_WORDS;
  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);

  // SAMPLE COUNTER AND FRAME MARKS
  // The mark is registered like the channelizer's input register, so it lines up with the sample
  // that sched.sample_valid accepts.
  logic [31:0] sample_count;
  logic        mark_reg;

  // The count is the stamp of the sample accepted in the same cycle, so its increment cannot wait
  // a cycle like that of the event counters. A register holds the carry into each bit instead,
  // and the carries of the next count are formed from registers alone, so the late
  // sched.sample_valid only enables the flops. Written as an add under an enable, the count is
  // synthesized with the enable at the start of the carry chain.
  logic [31:0] sample_carry;  // every lower bit of sample_count is one
  logic [31:0] sample_next;
  logic [31:0] carry_next;

  assign sample_next = sample_count ^ sample_carry;

  always_comb begin
    logic lower_ones;
    lower_ones = 1'b1;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      carry_next[bit_index] = lower_ones;
      lower_ones = lower_ones && sample_next[bit_index];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count <= '0;
      sample_carry <= 32'd1;
    end else if (sched.sample_valid) begin
      sample_count <= sample_next;
      sample_carry <= carry_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_reg <= 1'b0;
    end else begin
      mark_reg <= s_axis_tuser_mark;
    end
  end

  assign sched.sample_count = sample_count;
  assign mark.valid         = sched.sample_valid && mark_reg;
  assign mark.stamp         = sample_count;
  assign mark.count         = sample_count;

  // SHADOW STORE
  ra_cfg_t             shadow       [NUM_CAR];
  logic                shadow_wr_en;
  logic    [IDX_W-1:0] shadow_car;
  logic    [      2:0] shadow_word;
  logic    [     31:0] shadow_wdata;
  logic    [     31:0] shadow_rdata;

  rdm_ra_ctrl_shadow #(
      .NUM_CAR(NUM_CAR)
  ) u_shadow (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (shadow_wr_en),
      .wr_car (shadow_car),
      .wr_word(shadow_word),
      .wr_data(shadow_wdata),
      .rd_car (shadow_car),
      .rd_word(shadow_word),
      .rd_data(shadow_rdata),
      .shadow (shadow)
  );

  // APPLY
  ra_apply_state_e                    state         [NUM_CAR];
  ra_cfg_t                            active        [NUM_CAR];
  logic            [     NUM_CAR-1:0] marker;
  logic            [     NUM_CAR-1:0] inject_due;
  logic            [     NUM_CAR-1:0] inject_flush;
  logic            [     NUM_CAR-1:0] chan_en;
  logic            [     NUM_CAR-1:0] flush;
  logic            [     NUM_CAR-1:0] retune;
  logic            [     NUM_CAR-1:0] collecting;
  logic            [     NUM_CAR-1:0] busy;
  logic            [     NUM_CAR-1:0] in_collection;
  logic            [     MATCH_W-1:0] last_low      [NUM_CAR];
  // verilator lint_off UNUSEDSIGNAL
  // The upper bits are read by the bound checker only
  logic            [     COUNT_W-1:0] last_stamp    [NUM_CAR];
  // verilator lint_on UNUSEDSIGNAL
  logic            [     BOUND_W-1:0] active_bound  [NUM_CAR];
  logic            [  PAGE_CNT_W-1:0] in_force      [NUM_CAR];
  logic            [  PAGE_CNT_W-1:0] prev_force    [NUM_CAR];
  logic            [  PAGE_CNT_W-1:0] held          [NUM_CAR];
  logic            [RA_BANKS_MAX-1:0] bank_locked;
  logic                               misorder;
  logic                               cmd_valid;
  logic            [       IDX_W-1:0] cmd_car;
  logic                               cmd_flush;
  logic            [     BOUND_W-1:0] admit_bound;

  rdm_ra_ctrl_apply #(
      .NUM_CAR (NUM_CAR),
      .RA_BANKS(RA_BANKS)
  ) u_apply (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_car      (cmd_car),
      .cmd_flush    (cmd_flush),
      .cmd_bound    (admit_bound),
      .shadow       (shadow),
      .collecting   (collecting),
      .busy         (busy),
      .in_collection(in_collection),
      .last_stamp   (last_low),
      .sample_valid (sched.sample_valid),
      .sample_count (sample_count[MATCH_W-1:0]),
      .inject_valid (sched.inject_valid),
      .inject_ch    (sched.inject_ch),
      .inject_due   (inject_due),
      .inject_flush (inject_flush),
      .chan_en      (chan_en),
      .state        (state),
      .active       (active),
      .retune       (retune),
      .flush        (flush),
      .marker       (marker),
      .active_bound (active_bound),
      .in_force     (in_force),
      .prev_force   (prev_force),
      .bank_locked  (bank_locked),
      .misorder     (misorder)
  );

  // Every interface bit is driven or read one carrier at a time, because a lone unit sees its
  // interfaces at their default sizes.
  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    assign cfg.flush[car]          = flush[car];
    assign cfg.retune[car]         = retune[car];
    assign seq.flush[car]          = flush[car];
    assign collecting[car]         = cfg.collecting[car];
    assign in_collection[car]      = cfg.in_collection[car];
    assign last_stamp[car]         = cfg.last_stamp[car];
    assign last_low[car]           = last_stamp[car][MATCH_W-1:0];
    assign busy[car]               = seq.busy[car];
    assign cfg.cfg[car]            = active[car];
    assign sched.active_en[car]    = chan_en[car];
    assign sched.inject_due[car]   = inject_due[car];
    assign sched.inject_flush[car] = inject_flush[car];
    assign sched.pend_en[car]      = active[car].enable;
    assign sched.pend_rate[car]    = active[car].rate;
    assign sched.pend_bank[car]    = BANK_W'(active[car].bank);
    assign sched.pend_freq[car]    = active[car].freq;
    assign out_ctl.quota[car]      = in_force[car];
    assign held[car]               = out_ctl.held[car];
  end

  // ADMISSION
  logic                  admit_start;
  logic [     IDX_W-1:0] admit_car;
  logic                  admit_flush;
  logic                  admit_done;
  logic                  admit_ok;
  logic [PAGE_CNT_W-1:0] pages_used;

  rdm_ra_ctrl_admit #(
      .NUM_CAR   (NUM_CAR),
      .RA_BANKS  (RA_BANKS),
      .POOL_PAGES(POOL_PAGES)
  ) u_admit (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (admit_start),
      .start_car   (admit_car),
      .start_flush (admit_flush),
      .shadow      (shadow),
      .state       (state),
      .active      (active),
      .active_bound(active_bound),
      .in_force    (in_force),
      .prev_force  (prev_force),
      .held        (held),
      .done        (admit_done),
      .ok          (admit_ok),
      .bound       (admit_bound),
      .pages_used  (pages_used)
  );

  // COUNTERS
  logic                              clear_valid;
  logic                [  IDX_W-1:0] clear_car;
  logic                [INDEX_W-1:0] clear_index;
  logic                [       31:0] counts      [NUM_CAR] [NUM_COUNTERS];
  ra_reg_last_frame_t                last_frame  [NUM_CAR];
  ra_reg_last_counts_t               last_counts [NUM_CAR];

  rdm_ra_ctrl_count #(
      .NUM_CAR(NUM_CAR)
  ) u_count (
      .clk             (clk),
      .rst_n           (rst_n),
      .frame_valid     (seq.frame_valid),
      .frame_car       (seq.frame_car),
      .frame_number    (seq.frame_number),
      .frame_status    (seq.frame_status),
      .frame_passes    (seq.frame_passes),
      .frame_candidates(seq.frame_candidates),
      .frame_decodes   (seq.frame_decodes),
      .frame_errors    (seq.frame_errors),
      .frame_duplicates(seq.frame_duplicates),
      .drop_valid      (evt.drop_valid),
      .drop_car        (evt.drop_car),
      .drop_status     (evt.drop_status),
      .drop_number     (evt.drop_number),
      .store_sat_valid (evt.store_sat_valid),
      .store_sat_car   (evt.store_sat_car),
      .accept_valid    (evt.accept_valid),
      .accept_car      (evt.accept_car),
      .accept_outcome  (evt.accept_outcome),
      .cancel_valid    (evt.cancel_valid),
      .cancel_car      (evt.cancel_car),
      .sub_sat_valid   (evt.sub_sat_valid),
      .sub_sat_car     (evt.sub_sat_car),
      .deliver_valid   (out_ctl.deliver_valid),
      .deliver_ch      (out_ctl.deliver_ch),
      .sink_drop_valid (out_ctl.drop_valid),
      .sink_drop_ch    (out_ctl.drop_ch),
      .clear_valid     (clear_valid),
      .clear_car       (clear_car),
      .clear_index     (clear_index),
      .counts          (counts),
      .last_frame      (last_frame),
      .last_counts     (last_counts)
  );

  // REGISTER BLOCK
  logic unit_overflow;
  logic internal_event;

  // No APPLY marker reaches the output unit in this block, so a retirement is a fault.
  assign unit_overflow = overflow.chan_flag || overflow.pwr_flag || overflow.tim_flag ||
                         overflow.ddet_flag || overflow.frm_flag || overflow.dec_flag ||
                         overflow.out_flag;
  assign internal_event = unit_overflow || misorder || out_ctl.retire_valid;

  rdm_ra_ctrl_regs #(
      .NUM_CAR   (NUM_CAR),
      .RA_BANKS  (RA_BANKS),
      .POOL_PAGES(POOL_PAGES)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .coef            (coef),
      .shadow_wr_en    (shadow_wr_en),
      .shadow_car      (shadow_car),
      .shadow_word     (shadow_word),
      .shadow_wdata    (shadow_wdata),
      .shadow_rdata    (shadow_rdata),
      .state           (state),
      .active          (active),
      .marker          (marker),
      .collecting      (collecting),
      .busy            (busy),
      .in_force        (in_force),
      .held            (held),
      .active_bound    (active_bound),
      .last_frame      (last_frame),
      .last_counts     (last_counts),
      .counts          (counts),
      .bank_locked     (bank_locked),
      .sample_count    (sample_count),
      .pages_used      (pages_used),
      .clear_valid     (clear_valid),
      .clear_car       (clear_car),
      .clear_index     (clear_index),
      .admit_start     (admit_start),
      .admit_car       (admit_car),
      .admit_flush     (admit_flush),
      .admit_done      (admit_done),
      .admit_ok        (admit_ok),
      .cmd_valid       (cmd_valid),
      .cmd_car         (cmd_car),
      .cmd_flush       (cmd_flush),
      .frame_done_event(seq.frame_valid),
      .burst_drop_event(out_ctl.drop_valid),
      .frame_drop_event(evt.drop_valid),
      .overrun_event   (sched.overrun),
      .internal_event  (internal_event),
      .saturation_event(evt.store_sat_valid || evt.sub_sat_valid)
  );

endmodule

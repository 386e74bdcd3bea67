// Assertions bound to the random-access control unit.
module rdm_ra_ctrl_chk #(
    parameter  int unsigned NUM_CAR    = 4,
    parameter  int unsigned POOL_PAGES = 128,
    localparam int unsigned IDX_W      = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic [31:0] prdata,
    input logic irq,
    input logic [rdm_ra_pkg::RA_IRQ_W-1:0] irq_status,
    input logic [rdm_ra_pkg::RA_IRQ_W-1:0] irq_enable,
    input logic coef_req,
    input logic coef_ack,
    input rdm_ra_ctrl_pkg::ra_apply_state_e state[NUM_CAR],
    input rdm_ra_pkg::ra_cfg_t active[NUM_CAR],
    input rdm_ra_pkg::ra_cfg_t shadow[NUM_CAR],
    input logic [NUM_CAR-1:0] collecting,
    input logic [NUM_CAR-1:0] in_collection,
    input logic [rdm_pkg::COUNT_W-1:0] last_stamp[NUM_CAR],
    input logic [NUM_CAR-1:0] busy,
    input logic [NUM_CAR-1:0] retune,
    input logic [NUM_CAR-1:0] flush,  // to the collector and the sequencer
    input logic [NUM_CAR-1:0] inject_due,
    input logic inject_valid,
    input logic [rdm_pkg::CH_W-1:0] inject_ch,
    input logic sample_valid,
    input logic [rdm_pkg::COUNT_W-1:0] sample_count,
    input logic [rdm_pkg::COUNT_W-1:0] sample_carry,
    input logic overrun,
    input logic mark_valid,
    input logic [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] in_force[NUM_CAR],
    input logic misorder,
    input logic retire_valid,
    input logic frame_valid,
    input logic [rdm_ra_pkg::CAR_W-1:0] frame_car,
    input logic drop_valid,
    input logic [rdm_ra_pkg::CAR_W-1:0] drop_car,
    input logic accept_valid,
    input logic [rdm_ra_pkg::CAR_W-1:0] accept_car,
    input rdm_ra_pkg::acc_outcome_e accept_outcome,
    input logic cancel_valid,
    input logic [rdm_ra_pkg::CAR_W-1:0] cancel_car,
    input logic store_sat_valid,
    input logic [rdm_ra_pkg::CAR_W-1:0] store_sat_car,
    input logic sub_sat_valid,
    input logic [rdm_ra_pkg::CAR_W-1:0] sub_sat_car,
    input logic deliver_valid,
    input logic [rdm_pkg::CH_W-1:0] deliver_ch,
    input logic sink_drop_valid,
    input logic [rdm_pkg::CH_W-1:0] sink_drop_ch,
    input logic cmd_valid,
    input logic [IDX_W-1:0] cmd_car,
    input logic cmd_flush
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_ctrl_pkg::*;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB
  a_ready_in_access :
  assert property (pready |-> psel && penable)
  else $error("rdm_ra_ctrl: PREADY outside an access phase");

  a_wait_bound :
  assert property (psel && penable && !pready |-> ##[1:80] pready)
  else $error("rdm_ra_ctrl: access waited more than 80 cycles");

  a_response_known :
  assert property (pready |-> !$isunknown({pslverr, prdata}))
  else $error("rdm_ra_ctrl: unknown read data or error at PREADY");

  // The request is taken in the setup phase, so every access must follow one with the same
  // request.
  a_setup_first :
  assert property (psel && penable && !$past(penable) |-> $past(psel))
  else $error("rdm_ra_ctrl: access phase without a setup phase");

  a_request_stable :
  assert property (psel && penable |-> $stable({paddr, pwrite, pwdata, pstrb}))
  else $error("rdm_ra_ctrl: request changed between setup and access");

  a_coef_held :
  assert property (coef_req && !coef_ack |=> coef_req)
  else $error("rdm_ra_ctrl: coefficient request dropped before its acknowledge");

  // PER CARRIER
  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    ra_apply_state_e car_state;
    ra_cfg_t         active_set;
    ra_cfg_t         shadow_set;

    assign car_state = state[car];

    // Registered copies stand in for $past, which Verilator misreads on these array elements.
    // The copies of the first cycle after a reset hold the values of the reset cycle, which a
    // reset of one cycle leaves from before it, so the properties that read them wait a cycle.
    logic                          copied;
    ra_apply_state_e               prev_state;
    ra_cfg_t                       prev_active;
    ra_cfg_t                       prev_shadow;
    logic                          prev_collecting;
    logic                          prev_due;
    logic                          prev_busy;
    logic                          prev_sample;
    logic            [COUNT_W-1:0] prev_count;
    logic            [COUNT_W-1:0] prev_last_stamp;

    always_ff @(posedge clk) begin
      copied          <= rst_n;
      prev_state      <= car_state;
      prev_active     <= active_set;
      prev_shadow     <= shadow_set;
      prev_collecting <= collecting[car];
      prev_due        <= inject_due[car];
      prev_busy       <= busy[car];
      prev_sample     <= sample_valid;
      prev_count      <= sample_count;
      prev_last_stamp <= last_stamp[car];
    end
    assign active_set = active[car];
    assign shadow_set = shadow[car];

    a_state_known :
    assert property (car_state inside {RAP_IDLE, RAP_PENDING, RAP_DRAINING})
    else $error("rdm_ra_ctrl: carrier %0d in an unknown apply state", car);

    // The collector takes its snapshot at a frame's first sample and holds cfg for the frame.
    a_cfg_between_frames :
    assert property (disable iff (!rst_n || !copied) active_set != prev_active |-> !prev_collecting)
    else $error("rdm_ra_ctrl: carrier %0d set changed while a frame was collected", car);

    a_cfg_from_pending :
    assert property (disable iff (!rst_n || !copied)
      active_set != prev_active |-> prev_state == RAP_PENDING)
    else $error("rdm_ra_ctrl: carrier %0d set changed outside an apply", car);

    a_retune_with_apply :
    assert property (disable iff (!rst_n || !copied) retune[car] |-> active_set != prev_active)
    else $error("rdm_ra_ctrl: carrier %0d retune without a new set", car);

    a_shadow_held :
    assert property (disable iff (!rst_n || !copied)
      car_state == RAP_PENDING && prev_state == RAP_PENDING |-> shadow_set == prev_shadow)
    else $error("rdm_ra_ctrl: carrier %0d shadow set changed while pending", car);

    a_flush_one_cycle :
    assert property (flush[car] |=> !flush[car])
    else $error("rdm_ra_ctrl: carrier %0d flush longer than one cycle", car);

    a_flush_pending :
    assert property (flush[car] |-> car_state == RAP_PENDING)
    else $error("rdm_ra_ctrl: carrier %0d flush outside PENDING", car);

    a_due_after_apply :
    assert property (inject_due[car] |-> car_state != RAP_IDLE)
    else $error("rdm_ra_ctrl: carrier %0d marker due while IDLE", car);

    // The channelizer reads the new fields in the marker slot.
    a_pend_stable :
    assert property (disable iff (!rst_n || !copied)
      inject_due[car] && prev_due |-> active_set == prev_active)
    else $error("rdm_ra_ctrl: carrier %0d channelizer fields changed with a marker due", car);

    // INJECTION SAMPLE
    // The apply of cycle n is seen in cycle n + 1, with the retune pulse when a channelizer field
    // changed. A commit that saw a frame in collection while pending injects at the sample
    // stamped INJECT_DELAY after the frame's last stored sample, any other apply at the first
    // sample accepted in cycle n or later.
    logic               cmd_here;
    logic               pend_is_flush;
    logic               saw_frame;
    logic               stamp_rule;
    logic               applied;
    logic               due_rise;
    logic               open_first;
    logic               open_stamp;
    logic [COUNT_W-1:0] expect_stamp;
    logic [COUNT_W-1:0] stamp_ahead;

    assign applied = copied && prev_state == RAP_PENDING && car_state == RAP_DRAINING &&
        retune[car];

    assign cmd_here    = cmd_valid && 32'(cmd_car) == car;
    assign due_rise    = copied && inject_due[car] && !prev_due;
    assign stamp_rule  = saw_frame && !pend_is_flush;
    assign stamp_ahead = prev_last_stamp + COUNT_W'(INJECT_DELAY) - prev_count;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pend_is_flush <= 1'b0;
        saw_frame     <= 1'b0;
        open_first    <= 1'b0;
        open_stamp    <= 1'b0;
        expect_stamp  <= '0;
      end else begin
        if (cmd_here) begin
          pend_is_flush <= cmd_flush;
          saw_frame     <= 1'b0;
        end else if (car_state == RAP_PENDING && in_collection[car]) begin
          saw_frame <= 1'b1;
        end

        if (applied && stamp_rule) begin
          open_stamp   <= 1'b1;
          expect_stamp <= prev_last_stamp + COUNT_W'(INJECT_DELAY);
        end else if (applied && !prev_sample) begin
          open_first <= 1'b1;
        end
        if (due_rise) begin
          open_first <= 1'b0;
          open_stamp <= 1'b0;
        end
      end
    end

    a_stamp_ahead :
    assert property (disable iff (!rst_n || !copied)
      applied && stamp_rule |->
        stamp_ahead != '0 && 32'(stamp_ahead) <= INJECT_DELAY)
    else $error("rdm_ra_ctrl: carrier %0d applied with its injection sample not ahead", car);

    a_inject_first_now :
    assert property (disable iff (!rst_n || !copied)
      applied && !stamp_rule && prev_sample |-> due_rise)
    else $error("rdm_ra_ctrl: carrier %0d missed the sample of its apply cycle", car);

    a_inject_first :
    assert property (disable iff (!rst_n || !copied) open_first |-> due_rise == prev_sample)
    else $error("rdm_ra_ctrl: carrier %0d marker not at the first sample after its apply", car);

    a_inject_stamp :
    assert property (disable iff (!rst_n || !copied)
      open_stamp |-> due_rise == (prev_sample && prev_count == expect_stamp))
    else $error("rdm_ra_ctrl: carrier %0d marker not at the sample stamped %0h", car, expect_stamp);

    a_due_expected :
    assert property (disable iff (!rst_n || !copied)
      due_rise |-> open_first || open_stamp ||
        (applied && !stamp_rule && prev_sample))
    else $error("rdm_ra_ctrl: carrier %0d marker due without an apply", car);

    a_idle_after_drain :
    assert property (disable iff (!rst_n || !copied)
      car_state == RAP_IDLE && prev_state == RAP_DRAINING |-> !prev_busy)
    else $error("rdm_ra_ctrl: carrier %0d left DRAINING with a frame in SIC", car);

    a_in_force :
    assert property (in_force[car] >= (active[car].enable ? PAGE_CNT_W'(active[car].quota) : '0))
    else $error("rdm_ra_ctrl: carrier %0d quota in force below its active quota", car);
  end

  // POOL
  logic [PAGE_CNT_W+2:0] force_sum;

  always_comb begin
    force_sum = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      force_sum = force_sum + (PAGE_CNT_W + 3)'(in_force[car]);
    end
  end

  a_pool_fits :
  assert property (32'(force_sum) <= POOL_PAGES)
  else $error("rdm_ra_ctrl: quotas in force exceed the pool");

  // COMMANDS
  a_commit_only_idle :
  assert property (cmd_valid |-> 32'(cmd_car) < NUM_CAR)
  else $error("rdm_ra_ctrl: command for carrier %0d", cmd_car);

  // MARKERS AND EVENTS
  a_inject_due :
  assert property (inject_valid |-> 32'(inject_ch) < NUM_CAR && inject_due[inject_ch[IDX_W-1:0]])
  else $error("rdm_ra_ctrl: marker of channel %0d issued without an injection due", inject_ch);

  a_no_misorder :
  assert property (!misorder)
  else $error("rdm_ra_ctrl: marker slot out of order");

  a_no_retire :
  assert property (!retire_valid)
  else $error("rdm_ra_ctrl: an APPLY marker reached the output unit");

  a_mark_accepted :
  assert property (mark_valid |-> sample_valid)
  else $error("rdm_ra_ctrl: frame mark without an accepted sample");

  a_event_carrier :
  assert property ((frame_valid -> 32'(frame_car) < NUM_CAR) && (drop_valid -> 32'(drop_car) < NUM_CAR) &&
                   (accept_valid -> 32'(accept_car) < NUM_CAR) &&
                   (cancel_valid -> 32'(cancel_car) < NUM_CAR))
  else $error("rdm_ra_ctrl: event of a carrier at or above NUM_CAR");

  // SAMPLE COUNTER
  // The count is kept with the carry into each of its bits, formed a cycle ahead.
  logic               sample_copied;
  logic               prev_valid;
  logic [COUNT_W-1:0] prev_sample_count;

  always_ff @(posedge clk) begin
    sample_copied     <= rst_n;
    prev_valid        <= sample_valid;
    prev_sample_count <= sample_count;
  end

  a_sample_carry :
  assert property ((sample_count ^ sample_carry) == sample_count + COUNT_W'(1))
  else $error("rdm_ra_ctrl: sample counter carries do not match the count %0h", sample_count);

  a_sample_count :
  assert property (disable iff (!rst_n || !sample_copied)
    sample_count == prev_sample_count + COUNT_W'(prev_valid))
  else $error("rdm_ra_ctrl: sample count %0h does not follow the accepted samples", sample_count);

  // COUNTERS SEEN BY THE HOST
  // Each counter is kept here as the interface states it: an event counts in the cycle it
  // reaches control, and a clear leaves the count at the increment of its own cycle. A read must
  // return the value of the first cycle of its access phase. Because the unit adds events a cycle
  // late, the cases at risk are a read or a clear that meets an event in that cycle or the one
  // before.
  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);

  logic access_open;  // an access phase has started and not completed
  logic first_access;
  logic [CAR_W-1:0] addr_car;
  logic [CAR_WORD_W-1:0] addr_word;
  logic [INDEX_W-1:0] addr_index;
  logic addr_counter;
  logic addr_overrun;
  logic clear_counter;
  logic clear_overrun;
  logic [1:0] event_step[NUM_CAR][NUM_COUNTERS];
  logic [31:0] host_count[NUM_CAR][NUM_COUNTERS];
  logic [31:0] host_overrun;
  logic read_open;
  logic [31:0] read_expect;

  assign first_access = psel && penable && !access_open;
  assign addr_car = paddr[CAR_WORD_W+2+:CAR_W];
  assign addr_word = paddr[CAR_WORD_W+1:2];
  assign addr_index = INDEX_W'(addr_word - RC_FIRST_COUNTER);
  assign addr_counter = (paddr[15:CAR_WORD_W+CAR_W+2] == 6'b01_0000) &&
      (32'(addr_car) < NUM_CAR) && (addr_word >= RC_FIRST_COUNTER) &&
      (32'(addr_word - RC_FIRST_COUNTER) < NUM_COUNTERS);
  assign addr_overrun = paddr[15:2] == 14'(RG_OVERRUN_COUNT);
  assign clear_counter = first_access && pwrite && (pstrb == 4'hF) && addr_counter;
  assign clear_overrun = first_access && pwrite && (pstrb == 4'hF) && addr_overrun;

  always_comb begin
    for (int car = 0; car < NUM_CAR; car++) begin
      logic accept_here;
      accept_here = accept_valid && 32'(accept_car) == car;
      event_step[car][CNT_FRAMES] = 2'(frame_valid && 32'(frame_car) == car);
      event_step[car][CNT_FRAMES_DROPPED] = 2'(drop_valid && 32'(drop_car) == car);
      event_step[car][CNT_CANDIDATES] = 2'(accept_here);
      event_step[car][CNT_BURSTS] = 2'(deliver_valid && 32'(deliver_ch) == car);
      event_step[car][CNT_ERRORS] = 2'(accept_here &&
                                       (accept_outcome == ACC_CRC || accept_outcome == ACC_HEADER));
      event_step[car][CNT_DUPLICATES] = 2'(accept_here && accept_outcome == ACC_DUP);
      event_step[car][CNT_CANCELLATIONS] = 2'(cancel_valid && 32'(cancel_car) == car);
      event_step[car][CNT_SINK_DROPS] = 2'(sink_drop_valid && 32'(sink_drop_ch) == car);
      event_step[car][CNT_SATURATIONS] = 2'(store_sat_valid && 32'(store_sat_car) == car) +
          2'(sub_sat_valid && 32'(sub_sat_car) == car);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_open  <= 1'b0;
      host_overrun <= '0;
      read_open    <= 1'b0;
      read_expect  <= '0;
      for (int car = 0; car < NUM_CAR; car++) begin
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          host_count[car][index] <= '0;
        end
      end
    end else begin
      if (pready) begin
        access_open <= 1'b0;
      end else if (psel && penable) begin
        access_open <= 1'b1;
      end

      for (int car = 0; car < NUM_CAR; car++) begin
        for (int index = 0; index < NUM_COUNTERS; index++) begin
          if (clear_counter && 32'(addr_car) == car && 32'(addr_index) == index) begin
            host_count[car][index] <= 32'(event_step[car][index]);
          end else begin
            host_count[car][index] <= host_count[car][index] + 32'(event_step[car][index]);
          end
        end
      end
      host_overrun <= (clear_overrun ? '0 : host_overrun) + 32'(overrun);

      if (pready) begin
        read_open <= 1'b0;
      end
      if (first_access && !pwrite && (addr_counter || addr_overrun)) begin
        read_open <= 1'b1;
        for (int car = 0; car < NUM_CAR; car++) begin
          for (int index = 0; index < NUM_COUNTERS; index++) begin
            if (addr_counter && 32'(addr_car) == car && 32'(addr_index) == index) begin
              read_expect <= host_count[car][index];
            end
          end
        end
        if (addr_overrun) begin
          read_expect <= host_overrun;
        end
      end
    end
  end

  a_counter_read :
  assert property (pready && read_open |-> !pslverr && prdata == read_expect)
  else
    $error("rdm_ra_ctrl: counter read %0h, its first access cycle held %0h", prdata, read_expect);

  // INTERRUPT
  a_irq_level :
  assert property (irq == ((irq_status & irq_enable) != '0))
  else $error("rdm_ra_ctrl: irq does not follow IRQ_STATUS and IRQ_ENABLE");

endmodule

// Frame collector: cuts each carrier's 4-sps stream into frames and fills the carrier's banks.
module rdm_ra_fcol #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic                clk,
    input logic                rst_n,
          rdm_chan_pwr_if.sink in,
          rdm_ra_mark_if.fcol  mark,
          rdm_ra_cfg_if.fcol   cfg,
          rdm_ra_wr_if.fcol    wr,
          rdm_ra_frame_if.fcol frame,
          rdm_ra_evt_if.fcol   evt
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;

  localparam int unsigned CAR_IDX_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1;
  localparam int unsigned SAMPLE_W = LS_W + 2;  // sample within a slot
  localparam int unsigned RAIL_W = SAMP_W + 1;  // rounding sum of a rail
  localparam int unsigned HIGH_W = COUNT_W - STAMP_W;  // count bits above an item's stamp

  // INPUT
  logic ready;

  always_ff @(posedge clk) begin
    ready <= rst_n;
  end

  assign in.ready = ready;

  logic                        take;
  logic                        s1_valid;
  logic                        s1_data;
  logic        [CAR_IDX_W-1:0] s1_car;
  logic        [  COUNT_W-1:0] s1_stamp;
  logic signed [   SAMP_W-1:0] s1_i;
  logic signed [   SAMP_W-1:0] s1_q;
  logic        [   HIGH_W-1:0] count_high;
  logic        [   HIGH_W-1:0] count_high_less;
  logic                        count_wrapped;

  assign take = in.valid && ready && 32'(in.hdr.ch) < NUM_CAR;

  // STAMP EXTENSION
  // An item is never more than 2^15 samples older than the count, so its stamp gives the low bits
  // and the count the high bits, less one where the low bits have wrapped since the item. Both
  // high parts are formed beside the compare, so that no carry chain follows it.
  assign count_high      = mark.count[COUNT_W-1:STAMP_W];
  assign count_high_less = count_high - 1'b1;
  assign count_wrapped   = in.hdr.stamp > mark.count[STAMP_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
    s1_data  <= (in.hdr.kind == KIND_DATA);
    s1_car   <= CAR_IDX_W'(in.hdr.ch);
    s1_stamp <= {count_wrapped ? count_high_less : count_high, in.hdr.stamp};
    s1_i     <= in.i;
    s1_q     <= in.q;
  end

  // MARK REGISTER
  logic [COUNT_W-1:0] mark_stamp;

  always_ff @(posedge clk) begin
    if (mark.valid) begin
      mark_stamp <= mark.stamp;
    end
  end

  // CARRIERS
  logic          [    NUM_CAR-1:0] write_here;
  logic          [  FS_ADDR_W-1:0] write_addr   [NUM_CAR];
  logic          [    NUM_CAR-1:0] write_bank;
  logic          [    SHIFT_W-1:0] write_shift  [NUM_CAR];
  logic          [    NUM_CAR-1:0] hand_over;
  logic          [    NUM_CAR-1:0] ends_push;
  frame_status_e                   ends_status  [NUM_CAR];
  logic          [FRAME_NUM_W-1:0] ends_number  [NUM_CAR];
  logic          [    NUM_CAR-1:0] starts_push;
  frame_status_e                   starts_status[NUM_CAR];
  logic          [FRAME_NUM_W-1:0] starts_number[NUM_CAR];
  logic          [    NUM_CAR-1:0] done_s2;
  logic          [    NUM_CAR-1:0] done_bank_s2;

  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  logic [    NUM_CAR-1:0] collect;
  logic [    NUM_CAR-1:0] frame_start;
  logic [FRAME_NUM_W-1:0] frame_number[NUM_CAR];
  logic [            1:0] busy        [NUM_CAR];
  logic                   drop_lost;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    ra_cfg_t                   active;
    logic                      here;
    logic                      item_here;
    logic                      enabled;
    logic                      in_frame;
    logic                      mark_taken;
    logic    [   OFFSET_W-1:0] mark_offset;
    logic                      start_valid;
    logic    [    COUNT_W-1:0] start_stamp;
    logic    [    COUNT_W-1:0] start_distance;
    logic                      start_hit;
    logic                      retune_pending;
    logic                      retune_now;
    logic                      banks_full;
    logic                      preferred;
    logic                      last_handed;
    logic                      new_bank;
    logic                      bank;
    logic                      go;
    logic                      keep;
    logic                      last;
    logic                      cut;
    logic                      short_drop;
    logic    [FRAME_NUM_W-1:0] number;
    logic    [  FS_ADDR_W-1:0] addr;
    logic    [   SAMPLE_W-1:0] sample;
    logic    [     SLOT_W-1:0] slot;
    logic    [   SAMPLE_W-1:0] last_sample;
    logic    [     SLOT_W-1:0] last_slot;
    logic    [    SHIFT_W-1:0] shift;
    logic    [            1:0] held;
    logic                      in_collection;
    logic    [    COUNT_W-1:0] last_stamp;
    logic                      handed;
    ra_cfg_t                   snapshot       [2];
    logic    [FRAME_NUM_W-1:0] snapshot_number[2];

    assign active    = cfg.cfg[car];
    assign here      = s1_valid && 32'(s1_car) == car;
    assign item_here = here && s1_data;
    assign enabled   = active.enable;

    // The flush acts before the item of the same cycle.
    assign cut      = cfg.flush[car] && in_collection;
    assign in_frame = in_collection && !cfg.flush[car];

    // START DECISION
    // A mark's start is loaded one cycle late, and the start it replaces is ignored in that cycle.
    // The new start cannot be reached there, because the channelizer presents no data item of the
    // marked sample or a later one in the cycle of the mark.
    assign start_distance = s1_stamp - start_stamp;
    assign start_hit      = start_valid && enabled && !mark_taken && !start_distance[COUNT_W-1];
    assign retune_now     = retune_pending || cfg.retune[car];
    assign banks_full     = held[0] && held[1];
    assign preferred      = !last_handed;
    assign new_bank       = held[preferred] ? !preferred : preferred;

    assign frame_start[car] = item_here && start_hit;
    assign short_drop       = frame_start[car] && in_frame;
    assign go               = frame_start[car] && !retune_now && !banks_full;
    assign keep             = item_here && in_frame && !start_hit;
    assign last             = keep && sample == last_sample && slot == last_slot;

    // FRAME TIMER
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        start_valid    <= 1'b0;
        retune_pending <= 1'b0;
        in_collection  <= 1'b0;
        number         <= '0;
        last_handed    <= 1'b1;
        held           <= '0;
      end else begin
        if (!enabled) begin
          start_valid <= 1'b0;
        end else if (mark_taken) begin
          start_valid <= 1'b1;
        end else if (frame_start[car]) begin
          start_valid <= 1'b0;
        end

        retune_pending <= retune_now && !frame_start[car];

        if (go) begin
          in_collection <= 1'b1;
        end else if (last || cut || frame_start[car]) begin
          in_collection <= 1'b0;
        end

        if (!enabled) begin
          number <= '0;
        end else if (frame_start[car]) begin
          number <= number + 1'b1;
        end

        if (last) begin
          last_handed <= bank;
        end

        for (int unsigned which = 0; which < 2; which++) begin
          if (last && 32'(bank) == which) begin
            held[which] <= 1'b1;
          end else if (frame.release_bank[car] && 32'(frame.release_which[car]) == which) begin
            held[which] <= 1'b0;
          end
        end
      end
    end

    // START STAMP
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mark_taken <= 1'b0;
      end else begin
        mark_taken <= enabled && mark.valid;
      end
      if (mark.valid) begin
        mark_offset <= active.offset;
      end
      if (mark_taken) begin
        start_stamp <= mark_stamp + COUNT_W'(mark_offset);
      end
    end

    // FRAME POSITION
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank        <= 1'b0;
        addr        <= '0;
        sample      <= '0;
        slot        <= '0;
        last_sample <= '0;
        last_slot   <= '0;
        shift       <= '0;
      end else if (go) begin
        bank        <= new_bank;
        addr        <= FS_ADDR_W'(1);
        sample      <= SAMPLE_W'(1);
        slot        <= '0;
        last_sample <= {active.slot_len - 1'b1, 2'b11};
        last_slot   <= SLOT_W'(active.num_slots - 1'b1);
        shift       <= active.shift;
      end else if (keep) begin
        addr <= addr + 1'b1;
        if (sample == last_sample) begin
          sample <= '0;
          slot   <= slot + 1'b1;
        end else begin
          sample <= sample + 1'b1;
        end
      end
    end

    // LAST STORED SAMPLE
    // The load follows the write request, which reset suppresses, so a sample at its start
    // decision in a reset cycle never reaches the stamp.
    always_ff @(posedge clk) begin
      if (rst_n && (go || keep)) begin
        last_stamp <= s1_stamp;
      end
    end

    // SNAPSHOT BY BANK
    // The snapshot and number stay in place while the sequencer holds the bank, so the
    // hand-over outputs never see the next frame's start.
    always_ff @(posedge clk) begin
      if (go) begin
        snapshot[new_bank]        <= active;
        snapshot_number[new_bank] <= number;
      end
    end

    // WRITE REQUEST
    assign write_here[car]  = go || keep;
    assign write_addr[car]  = go ? '0 : addr;
    assign write_bank[car]  = go ? new_bank : bank;
    assign write_shift[car] = go ? active.shift : shift;
    assign hand_over[car]   = last;

    // DROPS
    assign ends_push[car]     = cut || short_drop;
    assign ends_status[car]   = cut ? FST_CUT : FST_SHORT;
    assign ends_number[car]   = snapshot_number[bank];
    assign starts_push[car]   = frame_start[car] && !go;
    assign starts_status[car] = retune_now ? FST_RETUNE : FST_DROPPED;
    assign starts_number[car] = number;

    // HAND-OVER
    logic done;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        done   <= 1'b0;
        handed <= 1'b0;
      end else begin
        done <= done_s2[car];
        if (done_s2[car]) begin
          handed <= done_bank_s2[car];
        end
      end
    end

    assign frame.done[car]        = done;
    assign frame.done_bank[car]   = handed;
    assign frame.done_number[car] = snapshot_number[handed];
    assign frame.done_cfg[car]    = snapshot[handed];

    assign collect[car]           = in_collection;
    assign cfg.collecting[car]    = in_collection || here;
    assign cfg.in_collection[car] = in_collection;
    assign cfg.last_stamp[car]    = last_stamp;
    assign frame_number[car]      = number;
    assign busy[car]              = held;
  end

  // STORE STAGE
  logic                        s2_valid;
  logic        [CAR_IDX_W-1:0] s2_car;
  logic                        s2_bank;
  logic        [FS_ADDR_W-1:0] s2_addr;
  logic        [  SHIFT_W-1:0] s2_shift;
  logic signed [   SAMP_W-1:0] s2_i;
  logic signed [   SAMP_W-1:0] s2_q;
  logic        [CAR_IDX_W-1:0] write_car;
  logic                        write_bank_any;
  logic        [FS_ADDR_W-1:0] write_addr_any;
  logic        [  SHIFT_W-1:0] write_shift_any;

  // At most one carrier writes in a cycle, so the request is an AND-OR of the carriers.
  always_comb begin
    write_car       = '0;
    write_bank_any  = 1'b0;
    write_addr_any  = '0;
    write_shift_any = '0;
    for (int unsigned car = 0; car < NUM_CAR; car++) begin
      if (write_here[car]) begin
        write_car       = write_car | CAR_IDX_W'(car);
        write_bank_any  = write_bank_any | write_bank[car];
        write_addr_any  = write_addr_any | write_addr[car];
        write_shift_any = write_shift_any | write_shift[car];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      done_s2  <= '0;
    end else begin
      s2_valid <= |write_here;
      done_s2  <= hand_over;
    end
    s2_car       <= write_car;
    s2_bank      <= write_bank_any;
    s2_addr      <= write_addr_any;
    s2_shift     <= write_shift_any;
    s2_i         <= s1_i;
    s2_q         <= s1_q;
    done_bank_s2 <= write_bank;
  end

  // ROUNDING AND SATURATION
  typedef struct packed {
    logic            sat;
    logic [FS_W-1:0] value;
  } rail_t;

  localparam logic signed [RAIL_W-1:0] STORE_MAX = RAIL_W'(2 ** (FS_W - 1) - 1);
  localparam logic signed [RAIL_W-1:0] STORE_MIN = ~STORE_MAX;

  function automatic rail_t store_rail(logic signed [SAMP_W-1:0] x, logic [SHIFT_W-1:0] shift);
    logic signed [RAIL_W-1:0] rounded;
    logic signed [RAIL_W-1:0] scaled;
    rail_t                    rail;
    rounded = RAIL_W'(x);
    if (shift != '0) begin
      rounded = rounded + (RAIL_W'(1) << (shift - 1'b1));
    end
    scaled   = rounded >>> shift;
    rail.sat = 1'b1;
    if (scaled > STORE_MAX) begin
      rail.value = STORE_MAX[FS_W-1:0];
    end else if (scaled < STORE_MIN) begin
      rail.value = STORE_MIN[FS_W-1:0];
    end else begin
      rail.sat   = 1'b0;
      rail.value = scaled[FS_W-1:0];
    end
    return rail;
  endfunction

  rail_t rail_i;
  rail_t rail_q;

  assign rail_i = store_rail(s2_i, s2_shift);
  assign rail_q = store_rail(s2_q, s2_shift);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.valid            <= 1'b0;
      evt.store_sat_valid <= 1'b0;
    end else begin
      wr.valid            <= s2_valid;
      evt.store_sat_valid <= s2_valid && (rail_i.sat || rail_q.sat);
    end
    wr.car            <= CAR_W'(s2_car);
    wr.bank           <= s2_bank;
    wr.addr           <= s2_addr;
    wr.data           <= {rail_q.value, rail_i.value};
    evt.store_sat_car <= CAR_W'(s2_car);
  end

  // DROP EVENTS
  rdm_ra_fcol_drop #(
      .NUM_CAR(NUM_CAR)
  ) u_drop (
      .clk          (clk),
      .rst_n        (rst_n),
      .ends_push    (ends_push),
      .ends_status  (ends_status),
      .ends_number  (ends_number),
      .starts_push  (starts_push),
      .starts_status(starts_status),
      .starts_number(starts_number),
      .evt          (evt),
      .overflow     (drop_lost)
  );

endmodule

// Per-carrier apply states, the active sets, channelizer markers and bank locks.
module rdm_ra_ctrl_apply #(
    parameter  int unsigned NUM_CAR  = 4,
    parameter  int unsigned RA_BANKS = 4,
    localparam int unsigned IDX_W    = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1
) (
    input logic clk,
    input logic rst_n,

    // accepted command, in the cycle its access completes
    input logic                                cmd_valid,
    input logic [                   IDX_W-1:0] cmd_car,
    input logic                                cmd_flush,
    input logic [rdm_ra_ctrl_pkg::BOUND_W-1:0] cmd_bound,

    input rdm_ra_pkg::ra_cfg_t               shadow    [NUM_CAR],
    input logic                [NUM_CAR-1:0] collecting,
    input logic                [NUM_CAR-1:0] busy,

    // frame collector
    input logic [                 NUM_CAR-1:0] in_collection,
    input logic [rdm_ra_ctrl_pkg::MATCH_W-1:0] last_stamp   [NUM_CAR], // low bits

    // channelizer
    input  logic                                sample_valid,
    input  logic [rdm_ra_ctrl_pkg::MATCH_W-1:0] sample_count,  // low bits
    input  logic                                inject_valid,
    input  logic [           rdm_pkg::CH_W-1:0] inject_ch,
    output logic [                 NUM_CAR-1:0] inject_due,
    output logic [                 NUM_CAR-1:0] inject_flush,
    output logic [                 NUM_CAR-1:0] chan_en,

    output rdm_ra_ctrl_pkg::ra_apply_state_e state[NUM_CAR],
    output rdm_ra_pkg::ra_cfg_t active[NUM_CAR],
    output logic [NUM_CAR-1:0] retune,
    output logic [NUM_CAR-1:0] flush,
    output logic [NUM_CAR-1:0] marker,
    output logic [rdm_ra_ctrl_pkg::BOUND_W-1:0] active_bound[NUM_CAR],
    output logic [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] in_force[NUM_CAR],
    output logic [rdm_ra_ctrl_pkg::PAGE_CNT_W-1:0] prev_force[NUM_CAR],  // previous quota, 0 once drained
    output logic [rdm_ra_pkg::RA_BANKS_MAX-1:0] bank_locked,
    output logic misorder
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_ctrl_pkg::*;

  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  function automatic logic [PAGE_CNT_W-1:0] quota_of(logic enable, logic [7:0] quota);
    return enable ? PAGE_CNT_W'(quota) : '0;
  endfunction

  // PER-CARRIER STATE
  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    logic                  cmd_here;
    logic                  inject_here;
    logic                  apply_now;
    logic                  chan_change;
    logic                  marker_wait;  // applied, the injection sample has not come
    logic                  fire;
    logic                  waited;  // a frame was in collection since the commit
    logic                  stamp_rule;
    logic                  stamp_wait;  // the injection sample is the one stamped marker_stamp
    logic [   MATCH_W-1:0] marker_stamp;
    logic                  stamp_hit;
    logic                  pend_flush;
    logic                  marker_flush;  // the waiting marker was sent by a flush
    logic [   BOUND_W-1:0] pend_bound;
    logic                  prev_live;  // frames of an older set may still be in SIC
    logic [PAGE_CNT_W-1:0] prev_quota;
    logic [  SETTLE_W-1:0] settle;

    assign cmd_here    = cmd_valid && (cmd_car == IDX_W'(car));
    assign inject_here = inject_valid && (inject_ch == CH_W'(car));

    assign chan_change = (shadow[car].enable != active[car].enable) ||
                         (shadow[car].rate != active[car].rate) ||
                         (shadow[car].bank != active[car].bank) ||
                         (shadow[car].freq != active[car].freq);

    // A command in the boundary cycle goes first, and the set applies from the next cycle on.
    assign apply_now = (state[car] == RAP_PENDING) && !collecting[car] && !flush[car] &&
                       !marker_wait && !inject_due[car] && !cmd_here;

    // A commit that waited for a frame injects INJECT_DELAY samples after the frame's last
    // stored sample, so the restarted filters keep the item grid. Any other apply injects at the
    // first sample accepted in the apply cycle or later. At the apply the stamp lies 1 to
    // INJECT_DELAY samples ahead, so the first match of the low MATCH_W bits is the stamp itself,
    // and the sample counter takes no 32-bit compare.
    assign stamp_rule = waited && !pend_flush;
    assign stamp_hit  = !stamp_wait || sample_count == marker_stamp;
    assign fire       = (apply_now && chan_change && !stamp_rule) || (marker_wait && stamp_hit);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[car]        <= RAP_IDLE;
        active[car]       <= '0;
        retune[car]       <= 1'b0;
        flush[car]        <= 1'b0;
        marker_wait       <= 1'b0;
        waited            <= 1'b0;
        stamp_wait        <= 1'b0;
        marker_stamp      <= '0;
        inject_due[car]   <= 1'b0;
        inject_flush[car] <= 1'b0;
        chan_en[car]      <= 1'b0;
        pend_flush        <= 1'b0;
        marker_flush      <= 1'b0;
        pend_bound        <= '0;
        active_bound[car] <= '0;
        prev_live         <= 1'b0;
        prev_quota        <= '0;
        settle            <= '0;
      end else begin
        retune[car] <= 1'b0;
        flush[car]  <= 1'b0;

        // command
        if (cmd_here) begin
          state[car] <= RAP_PENDING;
          flush[car] <= cmd_flush;
          pend_flush <= cmd_flush;
          pend_bound <= cmd_bound;
        end

        // frame seen while pending
        if (cmd_here || apply_now) begin
          waited <= 1'b0;
        end else if (state[car] == RAP_PENDING && in_collection[car]) begin
          waited <= 1'b1;
        end

        // frame boundary
        if (apply_now) begin
          state[car]        <= RAP_DRAINING;
          active[car]       <= shadow[car];
          active_bound[car] <= shadow[car].enable ? pend_bound : '0;
          retune[car]       <= chan_change;
          prev_live         <= 1'b1;
          prev_quota        <= in_force[car];
          settle            <= SETTLE_W'(SETTLE_CYCLES);
        end else if (settle != '0) begin
          settle <= settle - 1'b1;
        end

        // marker
        // A flush accepted while the marker waits must not mark it as its own.
        if (apply_now) begin
          marker_flush <= pend_flush;
        end
        if (apply_now && chan_change && stamp_rule) begin
          marker_wait  <= 1'b1;
          stamp_wait   <= 1'b1;
          marker_stamp <= last_stamp[car] + MATCH_W'(INJECT_DELAY);
        end
        if (fire && sample_valid) begin
          marker_wait       <= 1'b0;
          stamp_wait        <= 1'b0;
          inject_due[car]   <= 1'b1;
          inject_flush[car] <= marker_wait ? marker_flush : pend_flush;
        end else if (fire) begin
          marker_wait <= 1'b1;
        end
        if (inject_here) begin
          inject_due[car]   <= 1'b0;
          inject_flush[car] <= 1'b0;
          chan_en[car]      <= active[car].enable;
        end

        // old frames gone
        if (state[car] == RAP_DRAINING && settle == '0 && !busy[car] && !marker_wait &&
            !inject_due[car] && !cmd_here) begin
          state[car] <= RAP_IDLE;
          prev_live  <= 1'b0;
        end
      end
    end

    always_comb begin
      in_force[car] = quota_of(active[car].enable, active[car].quota);
      if (prev_live && prev_quota > in_force[car]) begin
        in_force[car] = prev_quota;
      end
    end

    assign prev_force[car] = prev_live ? prev_quota : '0;

    assign marker[car] = marker_wait || inject_due[car];
  end

  // BANK LOCK
  always_comb begin
    bank_locked = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      for (int bank = 0; bank < RA_BANKS; bank++) begin
        if (active[car].enable && active[car].bank == RA_BANK_W'(bank)) begin
          bank_locked[bank] = 1'b1;
        end
        if (state[car] == RAP_PENDING && shadow[car].enable &&
            shadow[car].bank == RA_BANK_W'(bank)) begin
          bank_locked[bank] = 1'b1;
        end
      end
    end
  end

  // MARKER ORDER
  logic inject_known;

  always_comb begin
    inject_known = 1'b0;
    for (int car = 0; car < NUM_CAR; car++) begin
      if (inject_ch == CH_W'(car) && inject_due[car]) begin
        inject_known = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      misorder <= 1'b0;
    end else begin
      misorder <= inject_valid && !inject_known;
    end
  end

endmodule

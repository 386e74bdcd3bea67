// Assertions bound to the frame collector.
module rdm_ra_fcol_chk #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic                                                    clk,
    input logic                                                    rst_n,
    input logic                                                    in_valid,
    input logic                                                    in_ready,
    input rdm_pkg::item_hdr_t                                      in_hdr,
    input logic                                                    mark_valid,
    input logic                      [       rdm_pkg::COUNT_W-1:0] mark_stamp,
    input logic                      [       rdm_pkg::COUNT_W-1:0] mark_count,
    input rdm_ra_pkg::ra_cfg_t                                     cfg            [NUM_CAR],
    input logic                      [                NUM_CAR-1:0] collecting,
    input logic                      [                NUM_CAR-1:0] in_collection,
    input logic                      [       rdm_pkg::COUNT_W-1:0] last_stamp     [NUM_CAR],
    input logic                                                    wr_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] wr_car,
    input logic                                                    wr_bank,
    input logic                      [  rdm_ra_pkg::FS_ADDR_W-1:0] wr_addr,
    input logic                      [                NUM_CAR-1:0] done,
    input logic                      [                NUM_CAR-1:0] done_bank,
    input logic                      [rdm_ra_pkg::FRAME_NUM_W-1:0] done_number    [NUM_CAR],
    input rdm_ra_pkg::ra_cfg_t                                     done_cfg       [NUM_CAR],
    input logic                      [                NUM_CAR-1:0] release_bank,
    input logic                      [                NUM_CAR-1:0] release_which,
    input logic                                                    drop_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] drop_car,
    input rdm_ra_pkg::frame_status_e                               drop_status,
    input logic                      [rdm_ra_pkg::FRAME_NUM_W-1:0] drop_number,
    input logic                                                    store_sat_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] store_sat_car,
    input logic                      [                NUM_CAR-1:0] frame_start,
    input logic                      [rdm_ra_pkg::FRAME_NUM_W-1:0] frame_number   [NUM_CAR],
    input logic                      [                        1:0] busy           [NUM_CAR],
    input logic                                                    drop_lost
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;

  localparam int unsigned RING = 4;  // frames a carrier can have between start and report

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // INPUT NEVER WAITS
  a_ready_high :
  assert property ($past(rst_n) |-> in_ready)
  else $error("rdm_ra_fcol: in.ready low out of reset");

  a_item_carrier :
  assert property (in_valid |-> 32'(in_hdr.ch) < NUM_CAR)
  else $error("rdm_ra_fcol: item for carrier %0d of a %0d-carrier build", in_hdr.ch, NUM_CAR);

  a_input_known :
  assert property (in_valid |-> !$isunknown(in_hdr))
  else $error("rdm_ra_fcol: unknown item header");

  // EVENTS
  a_drop_status :
  assert property (drop_valid |-> drop_status inside {FST_CUT, FST_DROPPED, FST_SHORT, FST_RETUNE})
  else $error("rdm_ra_fcol: drop event with status %0d", drop_status);

  a_drop_kept :
  assert property (!drop_lost)
  else $error("rdm_ra_fcol: a drop event found its slot still full");

  a_sat_with_write :
  assert property (store_sat_valid |-> wr_valid && store_sat_car == wr_car)
  else $error("rdm_ra_fcol: store_sat without a stored sample");

  a_done_single :
  assert property ($onehot0(done))
  else $error("rdm_ra_fcol: two hand-overs in one cycle");

  // ITEM HISTORY
  // Stamps and counts of the items one to three cycles back, kept by hand like the sets below.
  logic [STAMP_W-1:0] item_stamp[3];
  logic [COUNT_W-1:0] item_count[3];

  always_ff @(posedge clk) begin
    item_stamp <= {in_hdr.stamp, item_stamp[0:1]};
    item_count <= {mark_count, item_count[0:1]};
  end

  // Extended stamp of the item presented now
  logic [COUNT_W-1:0] item_now;

  assign item_now = mark_count - COUNT_W'(STAMP_W'(mark_count[STAMP_W-1:0] - in_hdr.stamp));

  // PER CARRIER
  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    logic [1:0] seq_held;  // banks the sequencer was given and has not returned
    logic wrote;
    logic [FS_ADDR_W-1:0] last_addr;
    logic last_bank;
    ra_cfg_t seen_cfg[2];
    logic [FRAME_NUM_W-1:0] ring[RING];
    logic [2:0] head;
    logic [2:0] outstanding;
    logic write_here;
    logic drop_here;
    int unsigned frame_len;
    ra_cfg_t car_cfg;
    ra_cfg_t last_cfg;  // kept by hand, because the simulator's $past misread array elements
    logic was_collecting;
    logic was_start;
    logic [FRAME_NUM_W-1:0] last_number;
    logic [FRAME_NUM_W-1:0] car_number;
    logic car_in_collection;
    logic [COUNT_W-1:0] car_last_stamp;
    logic [COUNT_W-1:0] last_seen;
    logic [COUNT_W-1:0] seen_before;
    logic [1:0] frame_open;  // in collection one and two cycles back
    logic [COUNT_W-1:0] mark_start;
    logic [COUNT_W-1:0] mark_gap;

    // Arrays are copied into plain signals for the sampled-value functions.
    assign car_cfg    = cfg[car];
    assign car_number = frame_number[car];
    assign car_in_collection = in_collection[car];
    assign car_last_stamp = last_stamp[car];
    assign write_here = wr_valid && 32'(wr_car) == car;
    assign drop_here  = drop_valid && 32'(drop_car) == car;
    assign frame_len  = 4 * 32'(done_cfg[car].num_slots) * 32'(done_cfg[car].slot_len);
    assign mark_start = mark_stamp + COUNT_W'(car_cfg.offset);
    assign mark_gap   = item_now - mark_start;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seq_held       <= '0;
        was_collecting <= 1'b0;
        was_start      <= 1'b0;
        wrote          <= 1'b0;
        head           <= '0;
        outstanding    <= '0;
      end else begin
        was_collecting <= collecting[car];
        was_start      <= frame_start[car];
        last_number    <= car_number;
        last_cfg       <= car_cfg;
        for (int unsigned which = 0; which < 2; which++) begin
          if (done[car] && 32'(done_bank[car]) == which) begin
            seq_held[which] <= 1'b1;
          end else if (release_bank[car] && 32'(release_which[car]) == which) begin
            seq_held[which] <= 1'b0;
          end
        end
        if (write_here) begin
          wrote     <= 1'b1;
          last_addr <= wr_addr;
          last_bank <= wr_bank;
          if (wr_addr == '0) begin
            seen_cfg[wr_bank] <= cfg[car];
          end
        end
        if (frame_start[car]) begin
          ring[(32'(head)+32'(outstanding))%RING] <= frame_number[car];
        end
        head <= 3'((32'(head) + 32'(done[car]) + 32'(drop_here)) % RING);
        outstanding <= outstanding + 3'(frame_start[car]) - 3'(done[car]) - 3'(drop_here);
      end
    end

    // Copied through reset as well, so that they are current in the first cycle after it.
    always_ff @(posedge clk) begin
      last_seen   <= car_last_stamp;
      seen_before <= last_seen;
      frame_open  <= {frame_open[0], car_in_collection};
    end

    // CONFIGURATION HANDSHAKE
    a_cfg_stable :
    assert property (was_collecting |-> car_cfg == last_cfg)
    else $error("rdm_ra_fcol: carrier %0d set changed while collecting", car);

    a_write_collecting :
    assert property (write_here |-> $past(collecting[car], 2))
    else $error("rdm_ra_fcol: carrier %0d written outside a frame", car);

    // FRAME IN COLLECTION AND LAST STAMP
    // A stored item is at stage 0 three cycles and at stage 1 two cycles before its write.
    a_in_collection :
    assert property (car_in_collection |-> collecting[car])
    else $error("rdm_ra_fcol: carrier %0d in collection without collecting", car);

    a_write_in_collection :
    assert property (write_here |-> (wr_addr == '0 ? frame_open[0] : frame_open[1]))
    else $error("rdm_ra_fcol: carrier %0d stored a sample outside its frame in collection", car);

    // The low bits are the item's stamp and the age fits the extension's range.
    a_last_stamp :
    assert property (write_here |-> last_seen[STAMP_W-1:0] == item_stamp[2] &&
        32'(item_count[2] - last_seen) <= 2 ** (STAMP_W - 1))
    else $error("rdm_ra_fcol: carrier %0d last stamp is not its stored sample's", car);

    // Two registered copies are compared, because the stamp read straight from the array
    // showed the simulator a change that no register made.
    a_last_stamp_held :
    assert property (last_seen != seen_before |-> write_here)
    else $error("rdm_ra_fcol: carrier %0d last stamp changed without a stored sample", car);

    // MARK LATENCY
    a_mark_ahead :
    assert property (mark_valid && car_cfg.enable && in_valid && 32'(in_hdr.ch) == car &&
        in_hdr.kind == KIND_DATA |-> mark_gap[COUNT_W-1])
    else $error("rdm_ra_fcol: carrier %0d item presented at or after its mark's start", car);

    // BANK OWNERSHIP
    a_handed_once :
    assert property (done[car] |-> !seq_held[done_bank[car]])
    else $error("rdm_ra_fcol: carrier %0d bank %0d handed over twice", car, done_bank[car]);

    a_release_held :
    assert property (release_bank[car] |-> seq_held[release_which[car]])
    else $error("rdm_ra_fcol: carrier %0d bank %0d returned but not held", car, release_which[car]);

    a_write_owned :
    assert property (write_here |-> !seq_held[wr_bank])
    else
      $error(
          "rdm_ra_fcol: carrier %0d bank %0d written while the sequencer holds it", car, wr_bank
      );

    a_owner_view :
    assert property ((seq_held & ~busy[car]) == '0)
    else $error("rdm_ra_fcol: carrier %0d sequencer holds a bank the collector thinks free", car);

    // FRAME CONTENT
    a_write_order :
    assert property (write_here && wr_addr != '0 |->
        wrote && wr_addr == last_addr + 1'b1 && wr_bank == last_bank)
    else $error("rdm_ra_fcol: carrier %0d wrote address %0d out of order", car, wr_addr);

    a_done_last :
    assert property (done[car] |->
        write_here && wr_bank == done_bank[car] && 32'(wr_addr) == frame_len - 1)
    else $error("rdm_ra_fcol: carrier %0d handed over without its last sample", car);

    a_done_snapshot :
    assert property (done[car] |-> done_cfg[car] == seen_cfg[done_bank[car]])
    else $error("rdm_ra_fcol: carrier %0d snapshot differs from the set at the first sample", car);

    // EXACTLY ONCE
    a_number_step :
    assert property (was_start |-> car_number == last_number + 1'b1)
    else $error("rdm_ra_fcol: carrier %0d frame number did not step", car);

    a_outstanding_bound :
    assert property (32'(outstanding) < RING)
    else $error("rdm_ra_fcol: carrier %0d has %0d frames unreported", car, outstanding);

    a_done_started :
    assert property (done[car] |-> outstanding != '0 && done_number[car] == ring[32'(head)%RING])
    else
      $error("rdm_ra_fcol: carrier %0d handed over frame %0d out of turn", car, done_number[car]);

    a_drop_started :
    assert property (drop_here |-> 32'(outstanding) > 32'(done[car]) &&
        drop_number == ring[(32'(head)+32'(done[car]))%RING])
    else $error("rdm_ra_fcol: carrier %0d dropped frame %0d out of turn", car, drop_number);
  end

endmodule

// Drop events of the frame collector, a short queue a carrier, one event out a cycle.
module rdm_ra_fcol_drop #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CAR-1:0] ends_push,  // frame in collection
    input rdm_ra_pkg::frame_status_e ends_status[NUM_CAR],
    input logic [rdm_ra_pkg::FRAME_NUM_W-1:0] ends_number[NUM_CAR],
    input logic [NUM_CAR-1:0] starts_push,  // frame at its start
    input rdm_ra_pkg::frame_status_e starts_status[NUM_CAR],
    input logic [rdm_ra_pkg::FRAME_NUM_W-1:0] starts_number[NUM_CAR],
    rdm_ra_evt_if.fcol evt,
    output logic overflow
);

  import rdm_ra_pkg::*;

  localparam int unsigned CAR_IDX_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1;

  // A carrier can drop three frames before the arbiter comes back to it: a frame cut short, the
  // frame that starts with the same item dropped at its start, and that frame cut by a flush a
  // cycle later. Four entries keep every event in order.
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = 2;
  localparam int unsigned COUNT_W = PTR_W + 1;

  typedef struct packed {
    frame_status_e          status;
    logic [FRAME_NUM_W-1:0] number;
  } drop_t;

  // ROUND ROBIN
  logic [CAR_IDX_W-1:0] pointer;
  logic [  NUM_CAR-1:0] pending;
  logic [  NUM_CAR-1:0] grant;
  logic                 grant_valid;

  assign grant_valid = |pending;

  always_comb begin
    grant = '0;
    for (int unsigned step = 0; step < NUM_CAR; step++) begin
      for (int unsigned car = 0; car < NUM_CAR; car++) begin
        if (grant == '0 && pending[car] && (32'(pointer) + step) % NUM_CAR == car) begin
          grant[car] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pointer <= '0;
    end else begin
      for (int unsigned car = 0; car < NUM_CAR; car++) begin
        if (grant[car]) begin
          pointer <= CAR_IDX_W'((car + 1) % NUM_CAR);
        end
      end
    end
  end

  // QUEUES
  logic  [NUM_CAR-1:0] lost;
  drop_t               head [NUM_CAR];

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    drop_t               entry     [DEPTH];
    logic  [  PTR_W-1:0] read_ptr;
    logic  [  PTR_W-1:0] write_ptr;
    logic  [COUNT_W-1:0] count;
    logic  [COUNT_W-1:0] pushes;
    logic  [COUNT_W-1:0] room;
    drop_t               first_in;
    drop_t               second_in;

    // A frame that ends in the same cycle as another starts is always the older one.
    assign first_in = ends_push[car] ? drop_t
'{ends_status[car], ends_number[car]}
        : drop_t
'{starts_status[car], starts_number[car]};
    assign second_in = drop_t'{starts_status[car], starts_number[car]};
    assign pushes = COUNT_W'(ends_push[car]) + COUNT_W'(starts_push[car]);
    assign room = COUNT_W'(DEPTH) - count + COUNT_W'(grant[car]);

    assign pending[car] = (count != '0);
    assign head[car]    = entry[read_ptr];
    assign lost[car]    = (pushes > room);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_ptr  <= '0;
        write_ptr <= '0;
        count     <= '0;
      end else begin
        read_ptr  <= read_ptr + PTR_W'(grant[car]);
        write_ptr <= write_ptr + PTR_W'(pushes);
        count     <= count + pushes - COUNT_W'(grant[car]);
      end
    end

    always_ff @(posedge clk) begin
      if (pushes != '0) begin
        entry[write_ptr] <= first_in;
      end
      if (pushes == COUNT_W'(2)) begin
        entry[write_ptr+PTR_W'(1)] <= second_in;
      end
    end
  end

  // EVENT OUT
  logic  [CAR_W-1:0] out_car;
  drop_t             out_drop;

  always_comb begin
    out_car  = '0;
    out_drop = drop_t'{FST_DONE, '0};
    for (int unsigned car = 0; car < NUM_CAR; car++) begin
      if (grant[car]) begin
        out_car  = CAR_W'(car);
        out_drop = head[car];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt.drop_valid <= 1'b0;
      overflow       <= 1'b0;
    end else begin
      evt.drop_valid <= grant_valid;
      overflow       <= |lost;
    end
    evt.drop_car    <= out_car;
    evt.drop_status <= out_drop.status;
    evt.drop_number <= out_drop.number;
  end

endmodule

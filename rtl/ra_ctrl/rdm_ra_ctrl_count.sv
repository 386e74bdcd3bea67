// Per-carrier event counters and the record of each carrier's last frame.
module rdm_ra_ctrl_count #(
    parameter  int unsigned NUM_CAR = 4,
    localparam int unsigned IDX_W   = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1
) (
    input logic clk,
    input logic rst_n,

    // frame that left SIC
    input logic                                                    frame_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] frame_car,
    input logic                      [rdm_ra_pkg::FRAME_NUM_W-1:0] frame_number,
    input rdm_ra_pkg::frame_status_e                               frame_status,
    input logic                      [     rdm_ra_pkg::IMAX_W-1:0] frame_passes,
    input logic                      [                        7:0] frame_candidates,
    input logic                      [                        7:0] frame_decodes,
    input logic                      [                        7:0] frame_errors,
    input logic                      [                        7:0] frame_duplicates,

    // datapath events
    input logic                                                    drop_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] drop_car,
    input rdm_ra_pkg::frame_status_e                               drop_status,
    input logic                      [rdm_ra_pkg::FRAME_NUM_W-1:0] drop_number,
    input logic                                                    store_sat_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] store_sat_car,
    input logic                                                    accept_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] accept_car,
    input rdm_ra_pkg::acc_outcome_e                                accept_outcome,
    input logic                                                    cancel_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] cancel_car,
    input logic                                                    sub_sat_valid,
    input logic                      [      rdm_ra_pkg::CAR_W-1:0] sub_sat_car,
    input logic                                                    deliver_valid,
    input logic                      [          rdm_pkg::CH_W-1:0] deliver_ch,
    input logic                                                    sink_drop_valid,
    input logic                      [          rdm_pkg::CH_W-1:0] sink_drop_ch,

    // host clear, in the first cycle of the access phase
    input logic                                             clear_valid,
    input logic [                                IDX_W-1:0] clear_car,
    input logic [$clog2(rdm_ra_ctrl_pkg::NUM_COUNTERS)-1:0] clear_index,

    output logic [31:0] counts[NUM_CAR][rdm_ra_ctrl_pkg::NUM_COUNTERS],
    output rdm_ra_ctrl_pkg::ra_reg_last_frame_t last_frame[NUM_CAR],
    output rdm_ra_ctrl_pkg::ra_reg_last_counts_t last_counts[NUM_CAR]
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_ctrl_pkg::*;

  localparam int unsigned INDEX_W = $clog2(NUM_COUNTERS);

  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    logic [1:0] step        [NUM_COUNTERS];
    logic       frame_here;
    logic       drop_here;
    logic       accept_here;

    assign frame_here  = frame_valid && (frame_car == CAR_W'(car));
    assign drop_here   = drop_valid && (drop_car == CAR_W'(car));
    assign accept_here = accept_valid && (accept_car == CAR_W'(car));

    // EVENTS
    always_comb begin
      step[CNT_FRAMES] = 2'(frame_here);
      step[CNT_FRAMES_DROPPED] = 2'(drop_here);
      step[CNT_CANDIDATES] = 2'(accept_here);
      step[CNT_BURSTS] = 2'(deliver_valid && (deliver_ch == CH_W'(car)));
      step[CNT_ERRORS] = 2'(accept_here && (accept_outcome inside {ACC_CRC, ACC_HEADER}));
      step[CNT_DUPLICATES] = 2'(accept_here && (accept_outcome == ACC_DUP));
      step[CNT_CANCELLATIONS] = 2'(cancel_valid && (cancel_car == CAR_W'(car)));
      step[CNT_SINK_DROPS] = 2'(sink_drop_valid && (sink_drop_ch == CH_W'(car)));
      step[CNT_SATURATIONS] = 2'(store_sat_valid && (store_sat_car == CAR_W'(car))) +
                              2'(sub_sat_valid && (sub_sat_car == CAR_W'(car)));
    end

    // COUNTERS
    for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
      rdm_ra_ctrl_counter #(
          .INC_W(2)
      ) u_counter (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear_valid && clear_car == IDX_W'(car) && clear_index == INDEX_W'(index)),
          .step (step[index]),
          .count(counts[car][index])
      );
    end

    // LAST FRAME
    // A drop in the same cycle as a frame leaving SIC is the newer frame, so it is kept.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last_frame[car]  <= '0;
        last_counts[car] <= '0;
      end else if (drop_here) begin
        last_frame[car]        <= '0;
        last_frame[car].number <= drop_number;
        last_frame[car].status <= drop_status;
        last_counts[car]       <= '0;
      end else if (frame_here) begin
        last_frame[car]             <= '0;
        last_frame[car].number      <= frame_number;
        last_frame[car].status      <= frame_status;
        last_frame[car].passes      <= frame_passes;
        last_counts[car].candidates <= frame_candidates;
        last_counts[car].decodes    <= frame_decodes;
        last_counts[car].errors     <= frame_errors;
        last_counts[car].duplicates <= frame_duplicates;
      end
    end
  end

endmodule

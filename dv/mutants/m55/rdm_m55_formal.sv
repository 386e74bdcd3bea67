// Burst front end beside its m55 copy, both from one state and one reset, on the same inputs.
module rdm_m55_formal
  import rdm_ra_pkg::*;
#(
    parameter  int unsigned EDGE  = 1,  // the edge checked, 6 for every edge from the sixth on
    localparam int unsigned SYM_W = 8,
    localparam int unsigned FE_W  = 16
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        req_valid,
    input logic        [    POS_W-1:0] req_pos,
    input logic signed [   FREQ_W-1:0] req_freq,
    input logic        [    SYM_W-1:0] req_first,
    input logic        [    SYM_W-1:0] req_count,
    input logic        [FS_WORD_W-1:0] fs_rd_data
);

  // DESIGNS
  logic                         gold_req_ready;
  logic                         gold_fs_rd_en;
  logic signed [FS_SADDR_W-1:0] gold_fs_rd_addr;
  logic                         gold_out_valid;
  logic        [     SYM_W-1:0] gold_out_index;
  logic signed [      FE_W-1:0] gold_out_i;
  logic signed [      FE_W-1:0] gold_out_q;
  logic                         gold_done;

  logic                         gate_req_ready;
  logic                         gate_fs_rd_en;
  logic signed [FS_SADDR_W-1:0] gate_fs_rd_addr;
  logic                         gate_out_valid;
  logic        [     SYM_W-1:0] gate_out_index;
  logic signed [      FE_W-1:0] gate_out_i;
  logic signed [      FE_W-1:0] gate_out_q;
  logic                         gate_done;

  rdm_ra_front u_gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (gold_req_ready),
      .req_pos   (req_pos),
      .req_freq  (req_freq),
      .req_first (req_first),
      .req_count (req_count),
      .fs_rd_en  (gold_fs_rd_en),
      .fs_rd_addr(gold_fs_rd_addr),
      .fs_rd_data(fs_rd_data),
      .out_valid (gold_out_valid),
      .out_index (gold_out_index),
      .out_i     (gold_out_i),
      .out_q     (gold_out_q),
      .done      (gold_done)
  );

  rdm_ra_front_m55 u_gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (gate_req_ready),
      .req_pos   (req_pos),
      .req_freq  (req_freq),
      .req_first (req_first),
      .req_count (req_count),
      .fs_rd_en  (gate_fs_rd_en),
      .fs_rd_addr(gate_fs_rd_addr),
      .fs_rd_data(fs_rd_data),
      .out_valid (gate_out_valid),
      .out_index (gate_out_index),
      .out_i     (gate_out_i),
      .out_q     (gate_out_q),
      .done      (gate_done)
  );

  // FIRST CYCLE
  logic first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // WHOLE STATE
  // Every register of both copies, the unreset ones included, so that the two copies start from
  // one arbitrary state. A register left out here would only start free in each copy. The q rail
  // of the filter sums is compared apart, because the copies differ there after the first edge.
  logic same_front;
  logic same_rotator;
  logic same_rest;
  logic same_group_q;
  logic same_upper_q;
  logic same_filter_q;
  logic same_point_q;
  logic same_state;

  assign same_front =
      u_gold.state == u_gate.state && u_gold.pos == u_gate.pos && u_gold.freq == u_gate.freq &&
      u_gold.first == u_gate.first && u_gold.count == u_gate.count &&
      u_gold.weight_row == u_gate.weight_row && u_gold.fs_rd_en == u_gate.fs_rd_en &&
      u_gold.fs_rd_addr == u_gate.fs_rd_addr && u_gold.phase == u_gate.phase &&
      u_gold.read_index == u_gate.read_index && u_gold.read_last == u_gate.read_last &&
      u_gold.fetch_valid == u_gate.fetch_valid && u_gold.fetch_theta == u_gate.fetch_theta &&
      u_gold.fetch_side == u_gate.fetch_side && u_gold.line_i == u_gate.line_i &&
      u_gold.line_q == u_gate.line_q && u_gold.line_valid == u_gate.line_valid &&
      u_gold.line_side == u_gate.line_side && u_gold.pair_i == u_gate.pair_i &&
      u_gold.pair_q == u_gate.pair_q && u_gold.product_i == u_gate.product_i &&
      u_gold.product_q == u_gate.product_q && u_gold.group_i == u_gate.group_i &&
      u_gold.group_q[4] == u_gate.group_q[4] && u_gold.upper_i == u_gate.upper_i &&
      u_gold.lower_i == u_gate.lower_i && u_gold.rest_i == u_gate.rest_i &&
      u_gold.rest_q == u_gate.rest_q && u_gold.mf_valid == u_gate.mf_valid &&
      u_gold.mf_side == u_gate.mf_side && u_gold.filter_valid == u_gate.filter_valid &&
      u_gold.filter_i == u_gate.filter_i && u_gold.filter_phase == u_gate.filter_phase &&
      u_gold.filter_last == u_gate.filter_last && u_gold.weight == u_gate.weight &&
      u_gold.point_i == u_gate.point_i && u_gold.point_valid == u_gate.point_valid &&
      u_gold.point_phase == u_gate.point_phase && u_gold.point_last == u_gate.point_last &&
      u_gold.interp_i == u_gate.interp_i && u_gold.interp_q == u_gate.interp_q &&
      u_gold.out_valid == u_gate.out_valid && u_gold.out_last == u_gate.out_last &&
      u_gold.done == u_gate.done && u_gold.out_i == u_gate.out_i &&
      u_gold.out_q == u_gate.out_q && u_gold.out_index == u_gate.out_index;

  assign same_rotator =
      u_gold.u_rotate.valid_stage == u_gate.u_rotate.valid_stage &&
      u_gold.u_rotate.side_stage == u_gate.u_rotate.side_stage &&
      u_gold.u_rotate.x_stage == u_gate.u_rotate.x_stage &&
      u_gold.u_rotate.y_stage == u_gate.u_rotate.y_stage &&
      u_gold.u_rotate.z_stage == u_gate.u_rotate.z_stage &&
      u_gold.u_rotate.out_valid == u_gate.u_rotate.out_valid &&
      u_gold.u_rotate.out_side == u_gate.u_rotate.out_side &&
      u_gold.u_rotate.out_i == u_gate.u_rotate.out_i &&
      u_gold.u_rotate.out_q == u_gate.u_rotate.out_q;

  assign same_rest = same_front && same_rotator;
  assign same_group_q = u_gold.group_q == u_gate.group_q;
  assign same_upper_q = u_gold.upper_q == u_gate.upper_q && u_gold.lower_q == u_gate.lower_q;
  assign same_filter_q = u_gold.filter_q == u_gate.filter_q;
  assign same_point_q = u_gold.point_q == u_gate.point_q;
  assign same_state = same_rest && same_group_q && same_upper_q && same_filter_q && same_point_q;

  // The zero taps' products, which the two copies add and subtract.
  logic zero_taps_clear;

  always_comb begin
    zero_taps_clear = 1'b1;
    for (int group = 0; group < 4; group++) begin
      if (u_gold.product_q[4*group+1] != '0 || u_gate.product_q[4*group+1] != '0) begin
        zero_taps_clear = 1'b0;
      end
    end
  end

  // PORTS
  always_comb begin
    assert (gold_req_ready == gate_req_ready);
    assert (gold_fs_rd_en == gate_fs_rd_en);
    assert (gold_fs_rd_addr == gate_fs_rd_addr);
    assert (gold_out_valid == gate_out_valid);
    assert (gold_out_index == gate_out_index);
    assert (gold_out_i == gate_out_i);
    assert (gold_out_q == gate_out_q);
    assert (gold_done == gate_done);
  end

  // STATE AFTER EACH EDGE
  // The copies start from one arbitrary state, in which the zero taps' products can be anything,
  // and the first edge is in reset. After it the copies differ at most in the q rail's filter
  // sums, one stage an edge, and the reset keeps the valid stages low until the difference has
  // passed the interpolator. From the fifth edge on they are in one state for good.
  logic after_edge[6];

  assign after_edge[0] = same_state;
  assign after_edge[1] = same_rest && zero_taps_clear && same_upper_q && same_filter_q &&
      same_point_q && !u_gold.mf_valid[2] && !u_gold.mf_valid[3] && !u_gold.filter_valid &&
      !u_gold.point_valid;
  assign after_edge[2] = same_rest && zero_taps_clear && same_group_q && same_filter_q &&
      same_point_q && !u_gold.mf_valid[3] && !u_gold.filter_valid && !u_gold.point_valid;
  assign after_edge[3] = same_rest && zero_taps_clear && same_group_q && same_upper_q &&
      same_point_q && !u_gold.filter_valid && !u_gold.point_valid;
  assign after_edge[4] = same_rest && zero_taps_clear && same_group_q && same_upper_q &&
      same_filter_q && !u_gold.point_valid;
  assign after_edge[5] = same_state && zero_taps_clear;

  // ONE EDGE
  // Each task takes any state that may hold before its edge and checks the state after it, so
  // that the tasks together cover every cycle from the reset on.
  localparam int unsigned BEFORE = (EDGE > 5) ? 5 : EDGE - 1;
  localparam int unsigned AFTER = (EDGE > 5) ? 5 : EDGE;

  always_comb begin
    if (first) begin
      assume (after_edge[BEFORE]);
      if (EDGE == 1) assume (!rst_n);
    end else begin
      assert (after_edge[AFTER]);
    end
  end

endmodule

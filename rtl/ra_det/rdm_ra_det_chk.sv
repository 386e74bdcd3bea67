// Assertions on the detector's visit handshake, frame reads and step budget.
module rdm_ra_det_chk
  import rdm_ra_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            visit_valid,
    input logic                            visit_ready,
    input logic        [         LS_W-1:0] visit_slot_len,
    input logic        [RA_SYNC_LEN_W-1:0] visit_sync_len,
    input logic        [          G_W-1:0] visit_guard,
    input logic                            visit_done,
    input logic        [              1:0] visit_count,
    input cand_t                           visit_cand    [CAND_MAX],
    input logic                            fs_rd_en,
    input logic signed [   FS_SADDR_W-1:0] fs_rd_addr,
    input logic                            fs_wr_en,
    input logic                            ram_wr_en,
    input logic                            ram_rd_en,
    input logic                            pos_valid,
    input logic        [              6:0] pos_index
);

  // VISIT HANDSHAKE
  logic        busy;
  int unsigned cycles;
  int unsigned budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      cycles <= 0;
      budget <= 0;
    end else if (visit_valid && visit_ready) begin
      busy   <= 1'b1;
      cycles <= 1;
      budget <= T_DET_PER_LS * 32'(visit_slot_len) + T_DET_BASE;
    end else if (visit_done) begin
      busy <= 1'b0;
    end else if (busy) begin
      cycles <= cycles + 1;
    end
  end

  property p_ready_only_idle;
    @(posedge clk) disable iff (!rst_n) visit_ready |-> !busy;
  endproperty
  assert property (p_ready_only_idle);

  property p_ready_low_in_reset;
    @(posedge clk) !rst_n |-> !visit_ready;
  endproperty
  assert property (p_ready_low_in_reset);

  property p_done_once;
    @(posedge clk) disable iff (!rst_n) visit_done |-> busy;
  endproperty
  assert property (p_done_once);

  property p_budget;
    @(posedge clk) disable iff (!rst_n) busy |-> cycles <= budget;
  endproperty
  assert property (p_budget);

  // Admission keeps the sync word and guard in range.
  property p_config_range;
    @(posedge clk) disable iff (!rst_n)
      visit_valid && visit_ready |->
        visit_sync_len >= RA_SYNC_LEN_W'(RA_SYNC_MIN) &&
        visit_sync_len <= RA_SYNC_LEN_W'(RA_SYNC_MAX) && visit_guard <= G_W'(G_MAX);
  endproperty
  assert property (p_config_range);

  // RESULT
  // Packed first, because the simulator fails on $stable of an array of structs.
  logic [CAND_MAX*$bits(cand_t)-1:0] result;

  assign result = {visit_cand[1], visit_cand[0]};
  property p_count_range;
    @(posedge clk) disable iff (!rst_n) visit_done |-> visit_count <= 2'(CAND_MAX);
  endproperty
  assert property (p_count_range);

  property p_unused_zero;
    @(posedge clk) disable iff (!rst_n)
      visit_done |-> (visit_count >= 2'd1 || visit_cand[0] == '0) &&
                     (visit_count == 2'd2 || visit_cand[1] == '0);
  endproperty
  assert property (p_unused_zero);

  property p_result_stable;
    @(posedge clk) disable iff (!rst_n) !busy && !(visit_valid && visit_ready) |=> $stable(
        {visit_count, result}
    );
  endproperty
  assert property (p_result_stable);

  // FRAME READS
  property p_reads_only_busy;
    @(posedge clk) disable iff (!rst_n) fs_rd_en |-> busy;
  endproperty
  assert property (p_reads_only_busy);

  property p_reads_ascend;
    @(posedge clk) disable iff (!rst_n) fs_rd_en ##1 fs_rd_en |-> fs_rd_addr == $past(
        fs_rd_addr
    ) + 1;
  endproperty
  assert property (p_reads_ascend);

  property p_no_write;
    @(posedge clk) disable iff (!rst_n) !fs_wr_en;
  endproperty
  assert property (p_no_write);

  // PRODUCT RAM
  property p_ram_phases;
    @(posedge clk) disable iff (!rst_n) !(ram_wr_en && ram_rd_en);
  endproperty
  assert property (p_ram_phases);

  // POSITIONS ONLY IN A VISIT
  // A position left in the correlator by a reset would reach the choice after the reset ends.
  property p_positions_in_visit;
    @(posedge clk) disable iff (!rst_n) pos_valid |-> busy;
  endproperty
  assert property (p_positions_in_visit);

  // POSITIONS ARRIVE IN ORDER
  property p_positions_ascend;
    @(posedge clk) disable iff (!rst_n) pos_valid && $past(
        pos_valid
    ) && busy && $past(
        busy
    ) |-> pos_index == $past(
        pos_index
    ) + 1;
  endproperty
  assert property (p_positions_ascend);

endmodule

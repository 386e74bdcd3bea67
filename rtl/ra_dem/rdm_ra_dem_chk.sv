// Assertions on the burst demodulator's command, decoder jobs and deinterleaver.
module rdm_ra_dem_chk
  import rdm_pkg::*;
  import rdm_ra_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    // command
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input logic                           cmd_done,
    input logic       [        CAR_W-1:0] cmd_car,
    input cand_t                          cmd_cand,
    input logic       [RA_SYNC_LEN_W-1:0] cmd_sync_len,
    input logic       [              4:0] cmd_rows,
    input logic       [              4:0] cmd_cols,
    // decoder jobs
    input logic                           dec_valid,
    input logic                           dec_ready,
    input item_hdr_t                      dec_hdr,
    input job_e                           dec_job,
    input logic                           dec_half,
    input logic       [              4:0] dec_rows,
    input logic       [              4:0] dec_cols,
    input end_cause_e                     dec_cause,
    // deinterleaver
    input logic                           dil_en,
    input logic                           dil_half,
    input logic       [              3:0] dil_row,
    input logic       [              3:0] dil_col,
    input logic                           dil_we,
    input logic       [              8:0] dil_wr_addr,
    // frame store
    input logic                           fs_rd_en,
    input logic                           fs_wr_en
);

  localparam int unsigned CYCLE_W = 16;

  // COMMAND SOURCE
  property p_cmd_held;
    @(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid && $stable(
        {cmd_car, cmd_cand, cmd_sync_len, cmd_rows, cmd_cols}
    );
  endproperty
  assert property (p_cmd_held);

  // The geometry that admission lets through
  property p_cmd_geometry;
    @(posedge clk) disable iff (!rst_n)
      cmd_valid |-> cmd_sync_len >= RA_SYNC_LEN_W'(RA_SYNC_MIN)
        && cmd_sync_len <= RA_SYNC_LEN_W'(RA_SYNC_MAX)
        && cmd_rows >= 5'd1 && cmd_rows <= 5'd16 && cmd_cols >= 5'd1 && cmd_cols <= 5'd16
        && 32'(cmd_rows) * 32'(cmd_cols) >= RC_MIN
        && 32'(cmd_sync_len) + 32'(cmd_rows) * 32'(cmd_cols) <= LS_MAX;
  endproperty
  assert property (p_cmd_geometry);

  // ONE COMMAND AT A TIME
  logic               busy;
  logic [CYCLE_W-1:0] cycles;
  logic [CYCLE_W-1:0] stalls;
  logic [CYCLE_W-1:0] bound;
  logic [        4:0] rows;
  logic [        4:0] cols;
  logic [        1:0] jobs_taken;
  logic               close_taken;
  logic [        8:0] writes;
  logic               half_seen;
  logic               last_half;
  logic [  CAR_W-1:0] car;
  logic               accept;
  logic               taken;

  assign accept = cmd_valid && cmd_ready;
  assign taken  = dec_valid && dec_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      jobs_taken  <= '0;
      close_taken <= 1'b0;
      half_seen   <= 1'b0;
    end else begin
      if (accept) begin
        busy        <= 1'b1;
        jobs_taken  <= '0;
        close_taken <= 1'b0;
      end else if (cmd_done) begin
        busy <= 1'b0;
      end
      if (taken) begin
        jobs_taken  <= jobs_taken + 2'd1;
        close_taken <= (dec_job == JOB_CLOSE);
      end
      if (taken && dec_job == JOB_BLOCK) begin
        half_seen <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      rows <= cmd_rows;
      cols <= cmd_cols;
      car <= cmd_car;
      cycles <= '0;
      stalls <= '0;
      writes <= '0;
      bound  <= CYCLE_W'(T_DEM_PER_LS * (32'(cmd_sync_len) + 32'(cmd_rows) * 32'(cmd_cols))
          + T_DEM_BASE);
    end else begin
      cycles <= cycles + CYCLE_W'(busy);
      stalls <= stalls + CYCLE_W'(dec_valid && !dec_ready);
      writes <= writes + 9'(dil_we);
    end
    if (taken && dec_job == JOB_BLOCK) begin
      last_half <= dec_half;
    end
  end

  property p_ready_only_idle;
    @(posedge clk) disable iff (!rst_n) busy && !cmd_done |-> !cmd_ready;
  endproperty
  assert property (p_ready_only_idle);

  property p_done_when_busy;
    @(posedge clk) disable iff (!rst_n) cmd_done |-> busy;
  endproperty
  assert property (p_done_when_busy);

  property p_done_after_close;
    @(posedge clk) disable iff (!rst_n) cmd_done |-> close_taken && jobs_taken == 2'd3;
  endproperty
  assert property (p_done_after_close);

  // Budget with the decoder's stalls taken out, against K symbols, which is no more than L_S
  property p_budget;
    @(posedge clk) disable iff (!rst_n) busy |-> cycles - stalls <= bound;
  endproperty
  assert property (p_budget);

  // DECODER JOBS
  property p_job_held;
    @(posedge clk) disable iff (!rst_n) dec_valid && !dec_ready |=> dec_valid && $stable(
        {dec_hdr, dec_job, dec_half, dec_rows, dec_cols, dec_cause}
    );
  endproperty
  assert property (p_job_held);

  property p_job_in_command;
    @(posedge clk) disable iff (!rst_n) dec_valid |-> busy && !cmd_done;
  endproperty
  assert property (p_job_in_command);

  property p_job_order;
    @(posedge clk) disable iff (!rst_n)
      taken |-> (jobs_taken == 2'd0 && dec_job == JOB_OPEN)
        || (jobs_taken == 2'd1 && dec_job == JOB_BLOCK)
        || (jobs_taken == 2'd2 && dec_job == JOB_CLOSE);
  endproperty
  assert property (p_job_order);

  property p_job_header;
    @(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec_hdr.ch == CH_W'(car) && dec_hdr.kind == KIND_DATA && !dec_hdr.flush;
  endproperty
  assert property (p_job_header);

  property p_block_shape;
    @(posedge clk) disable iff (!rst_n)
      dec_valid && dec_job == JOB_BLOCK |-> dec_rows == rows && dec_cols == cols
        && 32'(writes) == 32'(rows) * 32'(cols);
  endproperty
  assert property (p_block_shape);

  property p_close_normal;
    @(posedge clk) disable iff (!rst_n) dec_valid && dec_job == JOB_CLOSE |-> dec_cause == END_NORMAL;
  endproperty
  assert property (p_close_normal);

  property p_halves_alternate;
    @(posedge clk) disable iff (!rst_n)
      taken && dec_job == JOB_BLOCK && half_seen |-> dec_half != last_half;
  endproperty
  assert property (p_halves_alternate);

  // DEINTERLEAVER
  property p_write_in_command;
    @(posedge clk) disable iff (!rst_n) dil_we |-> busy && writes < 9'(32'(rows) * 32'(cols));
  endproperty
  assert property (p_write_in_command);

  property p_no_collision;
    @(posedge clk) disable iff (!rst_n)
      dil_we && dil_en |-> dil_wr_addr != {dil_half, dil_row, dil_col};
  endproperty
  assert property (p_no_collision);

  // The decoder reads the half of a queued block, never the one being filled
  property p_read_other_half;
    @(posedge clk) disable iff (!rst_n) dil_en && busy && !close_taken && jobs_taken < 2'd2
      |-> dil_half != dil_wr_addr[8];
  endproperty
  assert property (p_read_other_half);

  // FRAME STORE
  property p_reads_only;
    @(posedge clk) disable iff (!rst_n) !fs_wr_en;
  endproperty
  assert property (p_reads_only);

  property p_reads_in_command;
    @(posedge clk) disable iff (!rst_n) fs_rd_en |-> busy;
  endproperty
  assert property (p_reads_in_command);

  // KNOWN CONTROL
  property p_control_known;
    @(posedge clk) disable iff (!rst_n) !$isunknown(
        {cmd_ready, cmd_done, dec_valid, dil_we, fs_rd_en, fs_wr_en}
    );
  endproperty
  assert property (p_control_known);

endmodule

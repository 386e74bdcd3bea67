// Assertions on the canceller's command handshake, its frame store accesses and its events.
module rdm_ra_can_chk
  import rdm_ra_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cmd_valid,
    input logic                         cmd_ready,
    input logic                         cmd_twin_valid,
    input logic        [ PAYLOAD_W-1:0] cmd_bits,
    input logic                         cmd_done,
    input logic                         rd_en,
    input logic signed [FS_SADDR_W-1:0] rd_addr,
    input logic                         wr_en,
    input logic        [ FS_ADDR_W-1:0] wr_addr,
    input logic                         cancel_valid,
    input logic                         sub_sat_valid,
    input logic        [   FS_ADDR_W:0] frame_len,
    input logic                         regen_active
);

  logic                 busy;
  logic                 twin_expected;
  logic [          1:0] cancels;
  logic                 written;
  logic [FS_ADDR_W-1:0] last_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy    <= 1'b0;
      cancels <= '0;
      written <= 1'b0;
    end else begin
      if (cmd_valid && cmd_ready) begin
        busy          <= 1'b1;
        twin_expected <= cmd_twin_valid;
        cancels       <= '0;
      end else if (cmd_done) begin
        busy <= 1'b0;
      end
      if (cancel_valid) cancels <= cancels + 2'd1;
      if (wr_en) begin
        written      <= 1'b1;
        last_written <= wr_addr;
      end
      if (cancel_valid) written <= 1'b0;
    end
  end

  // COMMAND HANDSHAKE
  property p_valid_held;
    @(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid;
  endproperty
  assert property (p_valid_held);

  property p_ready_low_while_busy;
    @(posedge clk) disable iff (!rst_n) busy && !cmd_done |-> !cmd_ready;
  endproperty
  assert property (p_ready_low_while_busy);

  property p_done_only_busy;
    @(posedge clk) disable iff (!rst_n) cmd_done |-> busy;
  endproperty
  assert property (p_done_only_busy);

  property p_done_one_cycle;
    @(posedge clk) disable iff (!rst_n) cmd_done |=> !cmd_done;
  endproperty
  assert property (p_done_one_cycle);

  property p_bits_stable;
    @(posedge clk) disable iff (!rst_n) busy && !cmd_done |=> $stable(
        cmd_bits
    );
  endproperty
  assert property (p_bits_stable);

  // ONE CANCEL EVENT A COPY
  property p_cancel_count;
    @(posedge clk) disable iff (!rst_n) cmd_done |-> cancels == (twin_expected ? 2'd2 : 2'd1);
  endproperty
  assert property (p_cancel_count);

  property p_cancel_only_busy;
    @(posedge clk) disable iff (!rst_n) cancel_valid |-> busy;
  endproperty
  assert property (p_cancel_only_busy);

  // FRAME STORE
  property p_no_access_idle;
    @(posedge clk) disable iff (!rst_n) !busy |-> !rd_en && !wr_en;
  endproperty
  assert property (p_no_access_idle);

  property p_write_in_frame;
    @(posedge clk) disable iff (!rst_n) wr_en |-> {1'b0, wr_addr} < frame_len;
  endproperty
  assert property (p_write_in_frame);

  property p_regen_read_in_frame;
    @(posedge clk) disable iff (!rst_n) rd_en && regen_active |-> rd_addr >= 0 && rd_addr < $signed(
        {1'b0, frame_len}
    );
  endproperty
  assert property (p_regen_read_in_frame);

  property p_span_ascending;
    @(posedge clk) disable iff (!rst_n) wr_en && written |-> wr_addr == last_written + 1'b1;
  endproperty
  assert property (p_span_ascending);

  property p_sat_with_write;
    @(posedge clk) disable iff (!rst_n) sub_sat_valid |-> wr_en;
  endproperty
  assert property (p_sat_with_write);

endmodule

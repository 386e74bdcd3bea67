// Assertions bound to the top level: reset quiet, stream stability and burst framing.
module rdm_top_chk #(
    parameter int unsigned NUM_CH = 48
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   m_axis_tvalid,
    input logic                                   m_axis_tready,
    input logic            [                31:0] m_axis_tdata,
    input logic            [rdm_pkg::TUSER_W-1:0] m_axis_tuser,
    input logic                                   m_axis_tlast,
    input logic                                   psel,
    input logic                                   penable,
    input logic                                   pwrite,
    input logic            [                15:2] paddr,
    input logic            [                31:0] pwdata,
    input logic                                   pready,
    input logic                                   pslverr,
    input logic                                   irq,
    input logic                                   job_valid,
    input logic                                   job_ready,
    input logic            [   rdm_pkg::CH_W-1:0] job_ch,
    input rdm_pkg::kind_e                         job_kind,
    input rdm_pkg::job_e                          job,
    input logic                                   item_valid,
    input logic                                   item_ready,
    input logic            [   rdm_pkg::CH_W-1:0] item_ch,
    input rdm_pkg::kind_e                         item_kind,
    input rdm_pkg::oitem_e                        item
);

  import rdm_pkg::*;

  localparam int unsigned APB_WAIT_MAX = 256;
  localparam logic [15:0] COMMAND_ADDR = 16'h0014;
  localparam int unsigned COMMIT_BIT = 8;
  localparam int unsigned WAIT_W = $clog2(APB_WAIT_MAX + 2);

  default clocking cb @(posedge clk);
  endclocking

  tuser_t user;
  assign user = tuser_t'(m_axis_tuser);

  logic word_taken;
  logic job_taken;
  logic item_taken;
  assign word_taken = m_axis_tvalid && m_axis_tready;
  assign job_taken  = job_valid && job_ready;
  assign item_taken = item_valid && item_ready;

  // PACKET ON M_AXIS
  logic            in_packet;
  logic [CH_W-1:0] packet_ch;
  logic            packet_truncated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_packet        <= 1'b0;
      packet_ch        <= '0;
      packet_truncated <= 1'b0;
    end else if (word_taken) begin
      in_packet <= !m_axis_tlast;
      if (user.start) begin
        packet_ch        <= user.ch;
        packet_truncated <= user.truncated;
      end
    end
  end

  // OPEN BURSTS PER CHANNEL ON THE INTERNAL LINKS
  logic [NUM_CH-1:0] job_open;
  logic [NUM_CH-1:0] item_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= '0;
    end else if (job_taken && job_kind == KIND_DATA) begin
      if (job == JOB_OPEN) job_open[job_ch] <= 1'b1;
      if (job == JOB_CLOSE) job_open[job_ch] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_open <= '0;
    end else if (item_taken && item_kind == KIND_DATA) begin
      if (item == OITEM_OPEN) item_open[item_ch] <= 1'b1;
      if (item == OITEM_CLOSE) item_open[item_ch] <= 1'b0;
    end
  end

  // MARKERS OWED TO ACCEPTED COMMANDS
  // A flush that replaces a waiting commit owes no second marker, so the flag only sets.
  logic              command_taken;
  logic [  CH_W-1:0] command_ch;
  logic [NUM_CH-1:0] marker_owed;

  assign command_taken = psel && penable && pready && pwrite && !pslverr
                         && paddr[15:2] == COMMAND_ADDR[15:2];
  assign command_ch = pwdata[CH_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marker_owed <= '0;
    end else begin
      if (job_taken && job_kind == KIND_APPLY) marker_owed[job_ch] <= 1'b0;
      if (command_taken) marker_owed[command_ch] <= 1'b1;
    end
  end

  // APB WAIT
  logic [WAIT_W-1:0] apb_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !(psel && penable) || pready) apb_wait <= '0;
    else if (apb_wait <= WAIT_W'(APB_WAIT_MAX)) apb_wait <= apb_wait + 1'b1;
  end

  // RESET
  a_reset_quiet :
  assert property (!rst_n |=> !m_axis_tvalid && !pready && !irq);

  // AXI4-STREAM
  a_hold :
  assert property (disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=>
                   m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tlast
  ));

  a_end_is_last :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> user.last == m_axis_tlast);

  a_channel_range :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> 32'(user.ch) < NUM_CH);

  // BURST FRAMING ON M_AXIS
  a_start_outside_packet :
  assert property (disable iff (!rst_n) word_taken && user.start |-> !in_packet);

  a_word_inside_packet :
  assert property (disable iff (!rst_n) word_taken && !user.start |->
                   in_packet && user.ch == packet_ch);

  a_truncated_whole_packet :
  assert property (disable iff (!rst_n) word_taken && !user.start |->
                   user.truncated == packet_truncated);

  a_status_word_clean :
  assert property (disable iff (!rst_n) word_taken && user.start |->
                   !user.fade && user.quality == '0 && m_axis_tdata[21:16] == user.ch
                   && m_axis_tdata[31:25] == '0
                   && user.truncated == (m_axis_tdata[23:22] == END_TRUNCATED));

  // ONE END PER STARTED BURST ON THE INTERNAL LINKS
  a_job_channel_range :
  assert property (disable iff (!rst_n) job_valid |-> 32'(job_ch) < NUM_CH);

  a_job_open_once :
  assert property (disable iff (!rst_n) job_taken && job_kind == KIND_DATA && job == JOB_OPEN
                   |-> !job_open[job_ch]);

  a_job_inside_burst :
  assert property (disable iff (!rst_n) job_taken && job_kind == KIND_DATA && job != JOB_OPEN
                   |-> job_open[job_ch]);

  a_job_marker_closed :
  assert property (disable iff (!rst_n) job_taken && job_kind == KIND_APPLY |-> !job_open[job_ch]);

  a_item_channel_range :
  assert property (disable iff (!rst_n) item_valid |-> 32'(item_ch) < NUM_CH);

  a_item_open_once :
  assert property (disable iff (!rst_n) item_taken && item_kind == KIND_DATA && item == OITEM_OPEN
                   |-> !item_open[item_ch]);

  a_item_inside_burst :
  assert property (disable iff (!rst_n) item_taken && item_kind == KIND_DATA && item != OITEM_OPEN
                   |-> item_open[item_ch]);

  a_item_marker_closed :
  assert property (disable iff (!rst_n) item_taken && item_kind == KIND_APPLY
                   |-> !item_open[item_ch]);

  // ONE MARKER PER ACCEPTED COMMAND
  a_command_channel_range :
  assert property (disable iff (!rst_n) command_taken |-> 32'(command_ch) < NUM_CH);

  a_commit_nothing_owed :
  assert property (disable iff (!rst_n) command_taken && pwdata[COMMIT_BIT]
                   |-> !marker_owed[command_ch]);

  a_marker_owed :
  assert property (disable iff (!rst_n) job_taken && job_kind == KIND_APPLY
                   |-> marker_owed[job_ch]);

  // APB
  a_apb_wait_bounded :
  assert property (disable iff (!rst_n) apb_wait <= WAIT_W'(APB_WAIT_MAX));

endmodule

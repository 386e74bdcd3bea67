// Assertions bound to the burst framer.
module rdm_frm_chk
  import rdm_pkg::*;
  import rdm_frm_pkg::*;
#(
    parameter  int unsigned NUM_CH      = 48,
    parameter  int unsigned JOB_DEPTH   = 64,
    localparam int unsigned CH_IDX_W    = (NUM_CH > 1) ? $clog2(NUM_CH) : 1,
    localparam int unsigned DIL_ADDR_W  = CH_IDX_W + 1 + 2 * POS_W,
    localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 2)
) (
    input logic                          clk,
    input logic                          rst_n,
    // input link
    input logic                          in_valid,
    input logic                          in_ready,
    input item_hdr_t                     in_hdr,
    input logic signed [     SOFT_W-1:0] in_soft_i,
    input logic signed [     SOFT_W-1:0] in_soft_q,
    input logic                          in_present,
    // output link
    input logic                          out_valid,
    input logic                          out_ready,
    input item_hdr_t                     out_hdr,
    input job_e                          out_job,
    input logic                          out_half,
    input logic        [            4:0] out_rows,
    input logic        [            4:0] out_cols,
    input end_cause_e                    out_cause,
    // deinterleaver
    input logic                          dil_we,
    input logic        [ DIL_ADDR_W-1:0] dil_wr_addr,
    input logic                          dil_re,
    input logic        [       CH_W-1:0] dil_rd_ch,
    input logic                          dil_rd_half,
    // internals
    input logic                          block_push,           // a BLOCK job enters the queue
    input logic                          block_half,
    input logic        [   CH_IDX_W-1:0] block_ch,
    input logic        [JOB_COUNT_W-1:0] job_count,
    input logic                          overflow,
    input logic                          marker_busy,
    input logic                          accept,
    input logic                          plan_valid,
    input logic                          plan_ready,
    input logic                          plan_corr,
    input logic                          plan_live,            // the channel's set was loaded
    input logic        [      LEN_W-1:0] plan_len,
    input logic                          epoch      [NUM_CH],
    input logic        [            7:0] consumed   [NUM_CH],
    input logic                          shadow_req,
    input logic                          shadow_gnt,
    input logic        [       CH_W-1:0] shadow_ch,
    input logic        [            3:0] shadow_word
);

  // The first edge resets the control state, so checks start at the second.
  logic armed;

  always_ff @(posedge clk) begin
    armed <= rst_n;
  end

  // HANDSHAKES
  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    in_valid && !in_ready |=> in_valid && $stable(
      {in_hdr, in_soft_i, in_soft_q, in_present}
  ))
  else $error("rdm_frm: input item changed while stalled");

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    out_valid && !out_ready |=> out_valid && $stable(
      {out_hdr, out_job, out_half, out_rows, out_cols, out_cause}
  ))
  else $error("rdm_frm: job changed while stalled");

  a_shadow_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    shadow_req && !shadow_gnt |=> shadow_req && $stable(
      {shadow_ch, shadow_word}
  ))
  else $error("rdm_frm: shadow request changed before its grant");

  a_in_channel :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    in_valid |-> 32'(in_hdr.ch) < NUM_CH)
  else $error("rdm_frm: item for channel %0d", in_hdr.ch);

  a_marker_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) marker_busy |-> !accept)
  else $error("rdm_frm: item taken behind a marker");

  // JOB QUEUE
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !overflow)
  else $error("rdm_frm: job queue overflow");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) 32'(job_count) <= JOB_DEPTH)
  else $error("rdm_frm: job queue holds %0d", job_count);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) out_valid |-> job_count != '0)
  else $error("rdm_frm: job offered from an empty queue");

  // CORRELATOR
  // The configuration store is not reset. A channel that no marker has made live reads its
  // power-up words, so the length is judged on live channels only.
  a_pattern_length :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    plan_valid && plan_ready && plan_corr && plan_live
    |-> plan_len >= 6'd8 && plan_len <= 6'(SYNC_MAX))
  else $error("rdm_frm: correlation over %0d symbols", plan_len);

  // BURST ORDER
  // Every OPEN gets exactly one CLOSE, blocks lie between them, and a marker never finds a burst open.
  logic [  NUM_CH-1:0] open_burst;
  logic                out_take;
  logic [CH_IDX_W-1:0] out_ch;

  assign out_take = out_valid && out_ready;
  assign out_ch   = out_hdr.ch[CH_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_burst <= '0;
    end else if (out_take && out_hdr.kind == KIND_DATA) begin
      if (out_job == JOB_OPEN) begin
        open_burst[out_ch] <= 1'b1;
      end else if (out_job == JOB_CLOSE) begin
        open_burst[out_ch] <= 1'b0;
      end
    end
  end

  a_open_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    out_take && out_hdr.kind == KIND_DATA && out_job == JOB_OPEN |-> !open_burst[out_ch])
  else $error("rdm_frm: OPEN on channel %0d inside a burst", out_ch);

  a_block_open :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    out_take && out_hdr.kind == KIND_DATA && out_job != JOB_OPEN |-> open_burst[out_ch])
  else $error("rdm_frm: BLOCK or CLOSE on channel %0d outside a burst", out_ch);

  a_apply_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    out_take && out_hdr.kind == KIND_APPLY |-> !open_burst[out_ch])
  else $error("rdm_frm: APPLY on channel %0d inside a burst", out_ch);

  a_block_shape :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    out_take && out_hdr.kind == KIND_DATA && out_job == JOB_BLOCK |->
      out_rows >= 5'd1 && out_rows <= 5'd16 && out_cols >= 5'd1 && out_cols <= 5'd16)
  else $error("rdm_frm: BLOCK of %0d x %0d", out_rows, out_cols);

  // DEINTERLEAVER HALVES
  // A half is queued from its BLOCK push until the decoder takes the job, and readable from then until the
  // framer writes it again.
  logic [         1:0] queued  [NUM_CH];
  logic [         1:0] readable[NUM_CH];
  logic [CH_IDX_W-1:0] wr_ch;
  logic                wr_half;
  logic [CH_IDX_W-1:0] push_ch;

  assign wr_ch   = dil_wr_addr[DIL_ADDR_W-1-:CH_IDX_W];
  assign wr_half = dil_wr_addr[2*POS_W];
  assign push_ch = block_ch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        queued[ch]   <= '0;
        readable[ch] <= '0;
      end
    end else begin
      if (dil_we) begin
        readable[wr_ch][wr_half] <= 1'b0;
      end
      if (out_take && out_hdr.kind == KIND_DATA && out_job == JOB_BLOCK) begin
        queued[out_ch][out_half]   <= 1'b0;
        readable[out_ch][out_half] <= 1'b1;
      end
      if (block_push) begin
        queued[push_ch][block_half] <= 1'b1;
      end
    end
  end

  a_half_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) dil_we |-> !queued[wr_ch][wr_half])
  else
    $error("rdm_frm: channel %0d half %0d written before its BLOCK job was taken", wr_ch, wr_half);

  a_half_readable :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    dil_re |-> readable[dil_rd_ch[CH_IDX_W-1:0]][dil_rd_half])
  else
    $error(
        "rdm_frm: channel %0d half %0d read while the framer refills it", dil_rd_ch, dil_rd_half
    );

  a_read_channel :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) dil_re |-> 32'(dil_rd_ch) < NUM_CH)
  else $error("rdm_frm: deinterleaver read for channel %0d", dil_rd_ch);

  // HALF MARGIN
  // Measured, not asserted: the longest time from a BLOCK push to the first read of its half, and
  // the least time from the last read of a half to the first write that refills it. The second
  // is the margin that the two assertions above guard, and the run prints both at its end.
  longint unsigned                cycle;
  longint unsigned                pushed_at    [NUM_CH] [2];
  longint unsigned                read_at      [NUM_CH] [2];
  logic            [         1:0] read_seen    [NUM_CH];
  logic            [         1:0] refilling    [NUM_CH];
  longint unsigned                longest_wait;
  longint unsigned                least_margin;
  logic            [CH_IDX_W-1:0] wait_ch;
  logic            [CH_IDX_W-1:0] margin_ch;
  logic            [CH_IDX_W-1:0] rd_ch;

  assign rd_ch = dil_rd_ch[CH_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle        <= '0;
      longest_wait <= '0;
      least_margin <= '1;
      wait_ch      <= '0;
      margin_ch    <= '0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        read_seen[ch] <= '0;
        refilling[ch] <= '1;
      end
    end else begin
      cycle <= cycle + 1;
      if (dil_re) begin
        read_at[rd_ch][dil_rd_half] <= cycle;
        if (!read_seen[rd_ch][dil_rd_half]) begin
          read_seen[rd_ch][dil_rd_half] <= 1'b1;
          if (cycle - pushed_at[rd_ch][dil_rd_half] > longest_wait) begin
            longest_wait <= cycle - pushed_at[rd_ch][dil_rd_half];
            wait_ch      <= rd_ch;
          end
        end
      end
      if (dil_we && !refilling[wr_ch][wr_half]) begin
        refilling[wr_ch][wr_half] <= 1'b1;
        if (read_seen[wr_ch][wr_half] && cycle - read_at[wr_ch][wr_half] < least_margin) begin
          least_margin <= cycle - read_at[wr_ch][wr_half];
          margin_ch    <= wr_ch;
        end
      end
      if (block_push) begin
        pushed_at[push_ch][block_half] <= cycle;
        read_seen[push_ch][block_half] <= 1'b0;
        refilling[push_ch][block_half] <= 1'b0;
      end
    end
  end

  final begin
    if (longest_wait != 0) begin
      $display("rdm_frm: longest BLOCK wait %0d cycles (channel %0d)", longest_wait, wait_ch);
    end
    if (least_margin != '1) begin
      $display(
          "rdm_frm: least margin from a half's last read to its refill %0d cycles (channel %0d)",
          least_margin, margin_ch);
    end
  end

  // COVER POINTS
  c_close_normal :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_hdr.kind == KIND_DATA && out_job == JOB_CLOSE && out_cause == END_NORMAL);
  c_close_no_postamble :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_hdr.kind == KIND_DATA && out_job == JOB_CLOSE && out_cause == END_NO_POSTAMBLE);
  c_close_lost :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_hdr.kind == KIND_DATA && out_job == JOB_CLOSE && out_cause == END_LOST);
  c_close_truncated :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_hdr.kind == KIND_DATA && out_job == JOB_CLOSE && out_cause == END_TRUNCATED);
  c_flush_marker :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_hdr.kind == KIND_APPLY && out_hdr.flush);
  c_largest_block :
  cover property (@(posedge clk) disable iff (!rst_n)
    out_take && out_hdr.kind == KIND_DATA && out_job == JOB_BLOCK && out_rows == 5'd16 && out_cols == 5'd16);
  c_decoder_stall :
  cover property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready [* 8]);
  c_queue_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(job_count) > JOB_DEPTH - 8);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid && !in_ready && !marker_busy);

  // FEEDBACK
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_feedback
    logic [7:0] count;
    logic [7:0] count_q;
    logic       toggle;
    logic       toggle_q;

    assign count  = consumed[ch];
    assign toggle = epoch[ch];

    always_ff @(posedge clk) begin
      count_q  <= count;
      toggle_q <= toggle;
    end

    a_consumed_step :
    assert property (@(posedge clk) disable iff (!rst_n || !armed)
      count != count_q |-> count == count_q + 8'd1 || (count == '0 && toggle != toggle_q))
    else $error("rdm_frm: channel %0d consumed count jumped from %0d to %0d", ch, count_q, count);
  end

endmodule

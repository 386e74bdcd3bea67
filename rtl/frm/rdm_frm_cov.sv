// Cover points of the framer, and the read spacing of its context stores.
module rdm_frm_cov
  import rdm_pkg::*;
  import rdm_frm_pkg::*;
#(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned IDX_W  = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic accept,  // context stores read
    input logic s1_valid,
    input logic s2_valid,  // context read data in use
    input logic state_same,  // state store output equals its unregistered data
    input logic held_valid,
    input logic hazard,
    input logic report_valid,
    input logic post_found,  // a burst closes on its postamble
    input logic [INDEX_W-1:0] post_index,  // symbol index in the block when it is found
    input logic [LEN_W-1:0] post_len,
    input logic [WIN_W-1:0] post_win,
    // park after a commit inside a sync word
    input logic in_taken,  // a symbol (not a marker) enters the framer
    input logic [CH_W-1:0] in_ch,
    input logic [STAMP_W-1:0] in_stamp,
    input logic in_present,
    input logic open_push,  // an OPEN job enters the queue
    input logic [CH_W-1:0] open_ch_field,
    input logic [STAMP_W-1:0] open_stamp,
    input logic [NUM_CH-1:0] park_req,
    input logic [STAMP_W-1:0] commit_stamp[NUM_CH],
    input logic [CH_W-1:0] report_ch,
    input logic [STAMP_W-1:0] report_stamp,
    input logic shadow_gnt,
    input logic [CH_W-1:0] shadow_ch,
    input logic [3:0] shadow_word,
    input logic shadow_rvalid,
    input logic [5:0] shadow_sync_len
);

  // The first edge resets the control state, so checks start at the second.
  logic armed;

  always_ff @(posedge clk) begin
    armed <= rst_n;
  end

  // READ SPACING
  // The context stores are read on accept and their data is used while s2 holds the item. No
  // read falls in the cycle before a cycle of use, so one cycle of read latency more or less
  // gives the same data in every cycle of use.
  a_no_read_before_use :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) accept |=> !s2_valid);
  a_use_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s2_valid |-> $past(
      s1_valid
  ) || $past(
      s2_valid
  ));
  a_stage_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s1_valid |-> $past(accept));
  a_state_same_in_use :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) s2_valid |-> state_same);

  // COVER POINTS
  c_park_report :
  cover property (@(posedge clk) disable iff (!rst_n) report_valid);
  c_postamble_window_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      post_found && 32'(post_index) + 1 == 32'(post_len));
  c_postamble_window_end :
  cover property (@(posedge clk) disable iff (!rst_n)
      post_found && 32'(post_index) + 1 == 32'(post_len) + 32'(post_win) && post_win != '0);
  c_same_channel_wait :
  cover property (@(posedge clk) disable iff (!rst_n) held_valid && hazard && !s1_valid);

  // PARK AFTER A COMMIT INSIDE A SYNC WORD
  // The channel is armed at the first symbol stamped at or after n_c, as the framer arms it. The
  // commit fell inside the sync word when the OPEN comes within L_sync symbols of that symbol, and
  // the point is hit when the channel then parks on a symbol with present low. The last RING
  // symbols of each channel keep their stamp and present, to find the OPEN's and the park's symbol.
  localparam int unsigned RING = 4;
  localparam int unsigned LOADS = 8;

  logic [       15:0] sym_count    [NUM_CH];
  logic [STAMP_W-1:0] ring_stamp   [NUM_CH] [RING];
  logic               ring_present [NUM_CH] [RING];
  logic               sync_armed   [NUM_CH];
  logic [       15:0] arm_index    [NUM_CH];
  logic               sync_commit  [NUM_CH];
  logic [        5:0] sync_len     [NUM_CH];
  logic [   CH_W-1:0] load_ch      [ LOADS];
  logic [        3:0] load_word    [ LOADS];
  logic [        2:0] load_head;
  logic [        2:0] load_tail;
  logic [  IDX_W-1:0] sym_ch;
  logic [  IDX_W-1:0] open_ch;
  logic [  IDX_W-1:0] park_ch;
  logic               open_in_sync;
  logic               park_hit;

  assign sym_ch  = IDX_W'(in_ch);
  assign open_ch = IDX_W'(open_ch_field);
  assign park_ch = IDX_W'(report_ch);

  function automatic logic stamp_reached(logic [STAMP_W-1:0] stamp, logic [STAMP_W-1:0] n_c);
    logic [STAMP_W-1:0] diff;
    diff = stamp - n_c;
    return !diff[STAMP_W-1];
  endfunction

  // SYNC_LEN of each channel, from the framer's shadow loads in grant order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_head <= '0;
      load_tail <= '0;
    end else begin
      if (shadow_gnt) begin
        load_ch[load_tail]   <= shadow_ch;
        load_word[load_tail] <= shadow_word;
        load_tail            <= load_tail + 1'b1;
      end
      if (shadow_rvalid) begin
        if (load_word[load_head] == 4'(SH_SYNC_CFG) && 32'(load_ch[load_head]) < NUM_CH) begin
          sync_len[IDX_W'(load_ch[load_head])] <= shadow_sync_len;
        end
        load_head <= load_head + 1'b1;
      end
    end
  end

  // OPEN within L_sync symbols of the arming symbol
  always_comb begin
    logic [15:0] index;
    open_in_sync = 1'b0;
    for (int back = 1; back <= RING; back++) begin
      index = sym_count[open_ch] - 16'(back);
      if (sync_armed[open_ch] && ring_stamp[open_ch][index[1:0]] == open_stamp &&
          index - arm_index[open_ch] < 16'(sync_len[open_ch])) begin
        open_in_sync = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        sym_count[ch]   <= '0;
        sync_armed[ch]  <= 1'b0;
        sync_commit[ch] <= 1'b0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (!park_req[ch]) begin
          sync_armed[ch]  <= 1'b0;
          sync_commit[ch] <= 1'b0;
        end
      end
      if (in_taken && 32'(in_ch) < NUM_CH) begin
        ring_stamp[sym_ch][sym_count[sym_ch][1:0]]   <= in_stamp;
        ring_present[sym_ch][sym_count[sym_ch][1:0]] <= in_present;
        sym_count[sym_ch]                            <= sym_count[sym_ch] + 1'b1;
        if (park_req[sym_ch] && !sync_armed[sym_ch] && stamp_reached(
                in_stamp, commit_stamp[sym_ch]
            )) begin
          sync_armed[sym_ch] <= 1'b1;
          arm_index[sym_ch]  <= sym_count[sym_ch];
        end
      end
      if (open_push && 32'(open_ch_field) < NUM_CH && park_req[open_ch]) begin
        sync_commit[open_ch] <= open_in_sync;
      end
    end
  end

  always_comb begin
    logic [1:0] slot;
    park_hit = 1'b0;
    for (int back = 1; back <= RING; back++) begin
      slot = sym_count[park_ch][1:0] - 2'(back);
      if (report_valid && 32'(report_ch) < NUM_CH && sync_commit[park_ch] &&
          ring_stamp[park_ch][slot] == report_stamp && !ring_present[park_ch][slot]) begin
        park_hit = 1'b1;
      end
    end
  end

  c_park_after_sync_commit :
  cover property (@(posedge clk) disable iff (!rst_n) park_hit);

endmodule

bind rdm_frm rdm_frm_cov #(
    .NUM_CH(NUM_CH)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .s1_valid(s1_valid),
    .s2_valid(s2_valid),
    .state_same(state_rdata == u_state.read_data),
    .held_valid(held_valid),
    .hazard(hazard),
    .report_valid(park.report_valid),
    .post_found  (u_tail.data_job && u_tail.data_job_fields.job == rdm_pkg::JOB_CLOSE &&
                  u_tail.data_job_fields.cause == rdm_pkg::END_NORMAL),
    .post_index(u_tail.state.index),
    .post_len(u_tail.cfg.post_len),
    .post_win(u_tail.cfg.post_win),
    .in_taken(in.valid && in.ready && in.hdr.kind == rdm_pkg::KIND_DATA),
    .in_ch(in.hdr.ch),
    .in_stamp(in.hdr.stamp),
    .in_present(in.present),
    .open_push(job_push && job.hdr.kind == rdm_pkg::KIND_DATA && job.job == rdm_pkg::JOB_OPEN),
    .open_ch_field(job.hdr.ch),
    .open_stamp(job.hdr.stamp),
    .park_req(park.req),
    .commit_stamp(park.commit_stamp),
    .report_ch(park.report_ch),
    .report_stamp(park.report_stamp),
    .shadow_gnt(shadow.gnt),
    .shadow_ch(shadow.ch),
    .shadow_word(shadow.word),
    .shadow_rvalid(shadow.rvalid),
    .shadow_sync_len(shadow.rdata[5:0])
);

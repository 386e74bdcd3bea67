// Burst framer: sync and postamble correlation, censoring, deinterleaver writes and decoder jobs.
module rdm_frm
  import rdm_pkg::*;
  import rdm_frm_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic                   clk,
    input logic                   rst_n,
          rdm_ddet_frm_if.sink    in,
          rdm_frm_dec_if.source   out,
          rdm_dil_rd_if.owner     dil,
          rdm_burst_fb_if.framer  fb,
          rdm_park_if.framer      park,
          rdm_frm_evt_if.framer   evt,
          rdm_shadow_rd_if.client shadow,
          rdm_overflow_if.frm     overflow
);

  localparam int unsigned CH_IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned DIL_ADDR_W = CH_IDX_W + 1 + 2 * POS_W;
  localparam int unsigned JOB_W = $bits(job_t);
  // Items behind an acceptance are at most six plus the new one, and only the new one can be a
  // marker, which pushes two jobs. The decoder's own queue absorbs the worst case of the load.
  localparam int unsigned JOB_DEPTH = 16;
  localparam int unsigned JOB_RESERVE = 8;
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 2);

  // FEEDBACK FLOPS
  logic epoch[NUM_CH];
  logic [7:0] consumed[NUM_CH];
  logic [7:0] history[NUM_CH];
  logic [NUM_CH-1:0] hist_full;
  logic req_stale[NUM_CH];  // park request left over from before the last marker
  logic [NUM_CH-1:0] live;  // context written by a marker since reset

  // INPUT REGISTER
  // The offered item is registered first, so that ready never depends on the item's channel.
  logic held_valid;
  item_hdr_t held_hdr;
  logic signed [SOFT_W-1:0] held_soft_i;
  logic signed [SOFT_W-1:0] held_soft_q;
  logic held_present;
  logic accept;

  assign in.ready = rst_n && (!held_valid || accept);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (in.ready) begin
      held_valid <= in.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid && in.ready) begin
      held_hdr     <= in.hdr;
      held_soft_i  <= in.soft_i;
      held_soft_q  <= in.soft_q;
      held_present <= in.present;
    end
  end

  // ACCEPT
  logic                    hazard;
  logic                    job_room;
  logic                    marker_busy;
  logic                    marker_done;
  logic  [   CH_IDX_W-1:0] in_ch;
  item_t                   in_item;
  logic                    s1_valid;
  item_t                   s1_item;
  logic                    s2_valid;
  item_t                   s2_item;
  logic                    s2_go;
  logic                    plan_ready;
  logic                    query_hit;
  logic  [JOB_COUNT_W-1:0] job_count;

  assign in_ch = held_hdr.ch[CH_IDX_W-1:0];
  assign in_item.hdr = held_hdr;
  assign in_item.soft_i = held_soft_i;
  assign in_item.soft_q = held_soft_q;
  assign in_item.present = held_present;
  assign in_item.consumed = consumed[in_ch];
  assign in_item.hist_full = hist_full[in_ch];
  assign in_item.live = live[in_ch];

  assign hazard   = query_hit || (s1_valid && s1_item.hdr.ch == held_hdr.ch) ||
                    (s2_valid && s2_item.hdr.ch == held_hdr.ch);
  assign job_room = job_count <= JOB_COUNT_W'(JOB_DEPTH - JOB_RESERVE);
  assign s2_go = s2_valid && plan_ready;

  // A context read is only issued when the item ahead is sure to leave s2, so the RAM output
  // register holds s2's context for as long as s2 waits.
  assign accept = held_valid && !s1_valid && (!s2_valid || s2_go) && !marker_busy && !hazard && job_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid    <= 1'b0;
      s2_valid    <= 1'b0;
      marker_busy <= 1'b0;
    end else begin
      s1_valid <= accept;
      if (s1_valid) begin
        s2_valid <= 1'b1;
      end else if (s2_go) begin
        s2_valid <= 1'b0;
      end
      if (accept && held_hdr.kind == KIND_APPLY) begin
        marker_busy <= 1'b1;
      end else if (marker_done) begin
        marker_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_item <= in_item;
    end
    if (s1_valid) begin
      s2_item <= s1_item;
    end
  end

  // CONTEXT STORES
  logic                  state_we;
  logic   [CH_IDX_W-1:0] state_wr_ch;
  state_t                state_wdata;
  state_t                state_rdata;
  logic                  cfg_we;
  cfg_t                  cfg_wdata;
  cfg_t                  cfg_rdata;

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  ($bits(state_t)),
      .OUT_REG(1'b1)
  ) u_state (
      .clk    (clk),
      .wr_en  (state_we),
      .wr_addr(state_wr_ch),
      .wr_data(state_wdata),
      .rd_en  (accept),
      .rd_addr(in_ch),
      .rd_data(state_rdata)
  );

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  ($bits(cfg_t)),
      .OUT_REG(1'b1)
  ) u_cfg (
      .clk    (clk),
      .wr_en  (cfg_we),
      .wr_addr(state_wr_ch),
      .wr_data(cfg_wdata),
      .rd_en  (accept),
      .rd_addr(in_ch),
      .rd_data(cfg_rdata)
  );

  // CORRELATION PLAN
  // The state RAM is not reset, so a channel that no marker has cleared yet reads as idle.
  state_t                 state;
  logic                   is_apply;
  logic                   sync_try;
  logic                   post_try;
  logic   [    INDEX_W:0] index_next;
  logic                   in_window;
  desc_t                  plan_desc;
  logic   [    LEN_W-1:0] plan_len;
  logic   [PATTERN_W-1:0] plan_pattern;
  logic   [   FILL_W-1:0] plan_fill;

  assign state = s2_item.live ? state_rdata : '0;
  assign is_apply = s2_item.hdr.kind == KIND_APPLY;
  assign index_next = (INDEX_W + 1)'(state.index) + 1'b1;
  assign in_window  = index_next >= (INDEX_W + 1)'(cfg_rdata.post_len) &&
                      index_next <= (INDEX_W + 1)'(cfg_rdata.post_len) + (INDEX_W + 1)'(cfg_rdata.post_win);
  assign sync_try = !is_apply && !state.in_payload && !state.parked && s2_item.present;
  assign post_try = !is_apply && state.in_payload && state.blocks != '0 && in_window;

  assign plan_desc.item = s2_item;
  assign plan_desc.state = state;
  assign plan_desc.cfg = tail_fields(cfg_rdata);
  assign plan_desc.thr = post_try ? cfg_rdata.post_thr : cfg_rdata.sync_thr;
  assign plan_len = post_try ? cfg_rdata.post_len : cfg_rdata.sync_len;
  assign plan_pattern = post_try ? cfg_rdata.post_pattern : cfg_rdata.sync_pattern;
  // The sync word is searched only in symbols after the last close, so that the end of a strong
  // burst and the quiet after it cannot fire on a few symbols.
  assign plan_fill       = !post_try ? FILL_W'(state.searched) + 1'b1 :
                           s2_item.hist_full ? FILL_W'(HIST_DEPTH) :
                           FILL_W'(s2_item.consumed[HIST_PTR_W-1:0]) + 1'b1;

  // CORRELATOR
  logic  res_valid;
  desc_t res_desc;
  logic  res_detect;

  rdm_frm_corr #(
      .NUM_CH(NUM_CH)
  ) u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .hist_we     (accept && held_hdr.kind == KIND_DATA),
      .hist_ch     (in_ch),
      .hist_ptr    (consumed[in_ch][HIST_PTR_W-1:0]),
      .hist_i      (held_soft_i),
      .hist_q      (held_soft_q),
      .plan_ready  (plan_ready),
      .plan_valid  (s2_valid),
      .plan_desc   (plan_desc),
      .plan_corr   (sync_try || post_try),
      .plan_len    (plan_len),
      .plan_pattern(plan_pattern),
      .plan_fill   (plan_fill),
      .res_valid   (res_valid),
      .res_desc    (res_desc),
      .res_detect  (res_detect),
      .query_ch    (held_hdr.ch),
      .query_hit   (query_hit)
  );

  // LOADER
  logic load_done;
  cfg_t load_cfg;

  rdm_frm_load u_load (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (accept && held_hdr.kind == KIND_APPLY),
      .start_ch(held_hdr.ch),
      .done    (load_done),
      .cfg     (load_cfg),
      .shadow  (shadow)
  );

  // TAIL
  logic                  commit_due;
  logic [   STAMP_W-1:0] commit_age;
  logic [  CH_IDX_W-1:0] res_ch;
  logic                  dil_we;
  logic [DIL_ADDR_W-1:0] dil_wr_addr;
  logic [     DIL_W-1:0] dil_wdata;
  logic                  job_push;
  job_t                  job;
  logic                  fb_step;
  logic                  fb_restart;
  logic [  CH_IDX_W-1:0] fb_ch;
  logic                  fb_burst;

  // COMMIT HOLD
  // Control may drop the request when a flush replaces the commit, while symbols stamped before the
  // flush are still on their way. The framer keeps the commit until the channel's marker passes, and
  // ignores a request still high after that marker until it has been seen low.
  logic               commit_held [NUM_CH];
  logic [STAMP_W-1:0] commit_stamp[NUM_CH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        commit_held[ch] <= 1'b0;
        req_stale[ch]   <= 1'b0;
      end
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (fb_restart && fb_ch == CH_IDX_W'(ch)) begin
          commit_held[ch] <= 1'b0;
          req_stale[ch]   <= park.req[ch];
        end else if (park.req[ch] && !req_stale[ch]) begin
          commit_held[ch] <= 1'b1;
        end else if (!park.req[ch]) begin
          req_stale[ch] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (park.req[ch] && !req_stale[ch]) begin
        commit_stamp[ch] <= park.commit_stamp[ch];
      end
    end
  end

  // Stamps are compared modulo 2^16, so a stamp is due when it is less than half a wrap ahead.
  assign res_ch     = res_desc.item.hdr.ch[CH_IDX_W-1:0];
  assign commit_age = res_desc.item.hdr.stamp - commit_stamp[res_ch];
  assign commit_due = commit_held[res_ch] && !commit_age[STAMP_W-1];

  rdm_frm_tail #(
      .NUM_CH(NUM_CH)
  ) u_tail (
      .clk         (clk),
      .rst_n       (rst_n),
      .res_valid   (res_valid),
      .res_desc    (res_desc),
      .res_detect  (res_detect),
      .commit_due  (commit_due),
      .load_done   (load_done),
      .load_cfg    (load_cfg),
      .state_we    (state_we),
      .state_ch    (state_wr_ch),
      .state_wdata (state_wdata),
      .cfg_we      (cfg_we),
      .cfg_wdata   (cfg_wdata),
      .dil_we      (dil_we),
      .dil_addr    (dil_wr_addr),
      .dil_wdata   (dil_wdata),
      .job_push    (job_push),
      .job         (job),
      .fb_step     (fb_step),
      .fb_restart  (fb_restart),
      .fb_ch       (fb_ch),
      .fb_burst    (fb_burst),
      .marker_done (marker_done),
      .report_valid(park.report_valid),
      .report_ch   (park.report_ch),
      .report_stamp(park.report_stamp),
      .fade_onset  (evt.fade_onset),
      .fade_ch     (evt.fade_ch)
  );

  // DEINTERLEAVER
  rdm_ram_2p #(
      .DEPTH  (NUM_CH * 2 * HALF_WORDS),
      .WIDTH  (DIL_W),
      .OUT_REG(1'b1)
  ) u_dil (
      .clk    (clk),
      .wr_en  (dil_we),
      .wr_addr(dil_wr_addr),
      .wr_data(dil_wdata),
      .rd_en  (dil.en),
      .rd_addr({dil.ch[CH_IDX_W-1:0], dil.half, dil.row, dil.col}),
      .rd_data(dil.data)
  );

  // JOB QUEUE
  job_t out_job;

  rdm_frm_fifo #(
      .DEPTH(JOB_DEPTH),
      .WIDTH(JOB_W)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job),
      .pop_valid(out.valid),
      .pop_ready(out.ready),
      .pop_data (out_job),
      .count    (job_count),
      .overflow (overflow.frm_flag)
  );

  assign out.hdr   = out_job.hdr;
  assign out.job   = out_job.job;
  assign out.half  = out_job.half;
  assign out.rows  = out_job.rows;
  assign out.cols  = out_job.cols;
  assign out.cause = out_job.cause;

  // FEEDBACK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        epoch[ch]    <= 1'b0;
        consumed[ch] <= '0;
        history[ch]  <= '0;
      end
      hist_full <= '0;
      live      <= '0;
    end else if (fb_step) begin
      consumed[fb_ch] <= consumed[fb_ch] + 1'b1;
      history[fb_ch]  <= {history[fb_ch][6:0], fb_burst};
      if (consumed[fb_ch][HIST_PTR_W-1:0] == '1) begin
        hist_full[fb_ch] <= 1'b1;
      end
    end else if (fb_restart) begin
      epoch[fb_ch]     <= !epoch[fb_ch];
      consumed[fb_ch]  <= '0;
      history[fb_ch]   <= '0;
      hist_full[fb_ch] <= 1'b0;
      live[fb_ch]      <= 1'b1;
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_fb
    assign fb.epoch[ch]    = epoch[ch];
    assign fb.consumed[ch] = consumed[ch];
    assign fb.history[ch]  = history[ch];
  end

endmodule

// Burst detector of the random-access demodulator: sync word search over one slot.
module rdm_ra_det
  import rdm_ra_pkg::*;
  import rdm_ra_tables_pkg::*;
  import rdm_ra_det_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          rdm_ra_visit_if.det visit,
          rdm_ra_fs_if.user   fs
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_FILL,
    ST_FILL_WAIT,
    ST_CORR,
    ST_PICK_WAIT,
    ST_FINE,
    ST_FINE_WAIT,
    ST_DONE
  } state_e;

  localparam int unsigned GROUP_W = IDX_W - 2;

  state_e state;

  // VISIT SETTINGS
  logic [      FS_ADDR_W:0] base;
  logic [             63:0] sync;
  logic [RA_SYNC_LEN_W-1:0] sync_len;
  logic [              7:0] threshold;
  logic [        IDX_W-1:0] positions;  // 8G + 5
  logic [   READ_CNT_W-1:0] reads;  // 8G + 4L + 1 outputs and the filter span
  logic [      GROUP_W-1:0] groups;  // 2G + 2

  always_ff @(posedge clk) begin
    if (visit.valid && visit.ready) begin
      base <= (FS_ADDR_W + 1)'(visit.slot) * (FS_ADDR_W + 1)'(visit.cfg.slot_len) << 2;
      sync <= visit.cfg.sync;
      sync_len <= visit.cfg.sync_len;
      threshold <= visit.cfg.det_thr;
      positions <= (IDX_W'(visit.cfg.guard) << 3) + IDX_W'(5);
      reads     <= (READ_CNT_W'(visit.cfg.guard) << 3) + (READ_CNT_W'(visit.cfg.sync_len) << 2) +
          READ_CNT_W'(MF_TAPS);
      groups <= (GROUP_W'(visit.cfg.guard) << 1) + GROUP_W'(2);
    end
  end

  // CONTROL
  logic                      clear;
  logic  [   READ_CNT_W-1:0] read_count;
  logic  [      GROUP_W-1:0] group;
  logic  [RA_SYNC_LEN_W-1:0] term;
  logic                      term_last;
  logic                      written;
  logic                      pick_done;
  logic  [              1:0] pick_count;
  logic                      cand_index;
  logic                      fine_start;
  logic                      fine_done;
  cand_t                     fine_cand;

  logic idle_ready;

  // Gated by the reset itself, so that no visit is taken in the first cycle of a reset.
  assign visit.ready = idle_ready && rst_n;
  assign clear       = visit.valid && visit.ready;
  assign term_last   = term == sync_len - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      idle_ready <= 1'b0;
      visit.done <= 1'b0;
      read_count <= '0;
      group      <= '0;
      term       <= '0;
      cand_index <= 1'b0;
      fine_start <= 1'b0;
    end else begin
      visit.done <= 1'b0;
      fine_start <= 1'b0;
      case (state)
        ST_IDLE: begin
          idle_ready <= 1'b1;
          if (clear) begin
            idle_ready <= 1'b0;
            read_count <= '0;
            state      <= ST_FILL;
          end
        end
        ST_FILL: begin
          read_count <= read_count + 1'b1;
          if (read_count == reads - 1'b1) begin
            state <= ST_FILL_WAIT;
          end
        end
        ST_FILL_WAIT: begin
          if (written) begin
            group <= '0;
            term  <= RA_SYNC_LEN_W'(1);
            state <= ST_CORR;
          end
        end
        ST_CORR: begin
          term <= term + 1'b1;
          if (term_last) begin
            term  <= RA_SYNC_LEN_W'(1);
            group <= group + 1'b1;
            if (group == groups - 1'b1) begin
              state <= ST_PICK_WAIT;
            end
          end
        end
        ST_PICK_WAIT: begin
          cand_index <= 1'b0;
          if (pick_done) begin
            state <= (pick_count == 2'd0) ? ST_DONE : ST_FINE;
          end
        end
        ST_FINE: begin
          fine_start <= 1'b1;
          state      <= ST_FINE_WAIT;
        end
        ST_FINE_WAIT: begin
          if (fine_done) begin
            cand_index <= 1'b1;
            state      <= (!cand_index && pick_count == 2'd2) ? ST_FINE : ST_DONE;
          end
        end
        default: begin
          visit.done <= 1'b1;
          state      <= ST_IDLE;
        end
      endcase
    end
  end

  // RESULT
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      visit.count <= '0;
      visit.cand  <= '{default: '0};
    end else begin
      if (state == ST_PICK_WAIT && pick_done) begin
        visit.count <= pick_count;
      end
      if (fine_done) begin
        visit.cand[cand_index] <= fine_cand;
      end
    end
  end

  // FRAME READS
  // The store answers every address outside the frame with zero, so the window is read as is.
  logic [FS_RD_LAT-1:0] sample_valid;
  logic [FS_RD_LAT-1:0] sample_last;

  assign fs.rd_en   = state == ST_FILL;
  assign fs.rd_addr = $signed(FS_SADDR_W'(base)) - FS_SADDR_W'(LEAD) + FS_SADDR_W'(read_count);
  assign fs.wr_en   = 1'b0;
  assign fs.wr_addr = '0;
  assign fs.wr_data = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_valid <= '0;
      sample_last  <= '0;
    end else begin
      sample_valid <= {sample_valid[FS_RD_LAT-2:0], fs.rd_en};
      sample_last  <= {sample_last[FS_RD_LAT-2:0], fs.rd_en && read_count == reads - 1'b1};
    end
  end

  // FILTER AND PRODUCTS
  logic                   mf_wr_en;
  logic [WORD_ADDR_W-1:0] mf_wr_addr;
  logic [     WORD_W-1:0] mf_wr_data;
  logic                   corr_issue;
  logic [WORD_ADDR_W-1:0] corr_addr;
  logic [     WORD_W-1:0] corr_data;

  rdm_ra_det_mf u_mf (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .in_valid(sample_valid[FS_RD_LAT-1]),
      .in_last (sample_last[FS_RD_LAT-1]),
      .in_i    (fs.rd_data[X_W-1:0]),
      .in_q    (fs.rd_data[2*X_W-1:X_W]),
      .wr_en   (mf_wr_en),
      .wr_addr (mf_wr_addr),
      .wr_data (mf_wr_data),
      .written (written)
  );

  rdm_ram_2p #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_products (
      .clk    (clk),
      .wr_en  (mf_wr_en),
      .wr_addr(mf_wr_addr),
      .wr_data(mf_wr_data),
      .rd_en  (corr_issue),
      .rd_addr(corr_addr),
      .rd_data(corr_data)
  );

  // CORRELATION
  // Group g holds positions 4g .. 4g+3, and its term i reads word g + i.
  logic                    pos_valid;
  logic        [IDX_W-1:0] pos_index;
  logic signed [  C_W-1:0] pos_c_re;
  logic signed [  C_W-1:0] pos_c_im;
  logic        [  T_W-1:0] pos_total;
  logic        [  F_W-1:0] pos_mag;
  logic                    pos_eligible;

  assign corr_issue = state == ST_CORR;
  assign corr_addr  = WORD_ADDR_W'(group) + WORD_ADDR_W'(term);

  rdm_ra_det_corr u_corr (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .threshold   (threshold),
      .positions   (positions),
      .issue       (corr_issue),
      .issue_q     (sync[2*term[RA_SYNC_LEN_W-2:0]+:2]),
      .issue_first (term == RA_SYNC_LEN_W'(1)),
      .issue_last  (term_last),
      .issue_group (group),
      .rd_data     (corr_data),
      .pos_valid   (pos_valid),
      .pos_index   (pos_index),
      .pos_c_re    (pos_c_re),
      .pos_c_im    (pos_c_im),
      .pos_total   (pos_total),
      .pos_mag     (pos_mag),
      .pos_eligible(pos_eligible)
  );

  // CANDIDATES
  rec_t first;
  rec_t second;

  rdm_ra_det_pick u_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .positions   (positions),
      .pos_valid   (pos_valid),
      .pos_index   (pos_index),
      .pos_c_re    (pos_c_re),
      .pos_c_im    (pos_c_im),
      .pos_total   (pos_total),
      .pos_mag     (pos_mag),
      .pos_eligible(pos_eligible),
      .done        (pick_done),
      .count       (pick_count),
      .first       (first),
      .second      (second)
  );

  // The candidate is copied in ST_FINE, the cycle before the fine step starts, so that the
  // choice between the two candidates and the fine step's first comparisons fall in different
  // cycles.
  rec_t fine_position;

  always_ff @(posedge clk) begin
    if (state == ST_FINE) begin
      fine_position <= cand_index ? second : first;
    end
  end

  rdm_ra_det_fine u_fine (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (fine_start),
      .position(fine_position),
      .base    (base),
      .done    (fine_done),
      .cand    (fine_cand)
  );

  wire unused_car = ^visit.car;

endmodule

// TCM Viterbi decoder, time-shared over all channels.
module rdm_dec
  import rdm_pkg::*;
  import rdm_dec_pkg::*;
#(
    parameter int unsigned NUM_CH = 48
) (
    input logic                 clk,
    input logic                 rst_n,
          rdm_frm_dec_if.sink   in,
          rdm_dil_rd_if.reader  dil,
          rdm_dec_out_if.source out,
          rdm_overflow_if.dec   overflow
);

  // Jobs that can wait, from the worst case in the design note: a block of 256 steps takes at
  // most 600 cycles, the rate budget is 2·NUM_CH units, and every channel adds two jobs.
  localparam int unsigned BLOCK_CYCLES = 600;
  localparam int unsigned JOB_BOUND      = (NUM_CH * BLOCK_CYCLES * 2 * NUM_CH + 25599) / 25600
                                         + 2 * NUM_CH + 1;
  localparam int unsigned JOB_DEPTH = 1 << $clog2(JOB_BOUND);
  localparam int unsigned TRACE_DEPTH = 8;

  // JOB QUEUE
  job_t job_in;
  logic job_full;
  logic job_pop;
  logic job_valid;
  job_t job_head;
  logic job_overflow;

  always_comb begin
    job_in.hdr   = in.hdr;
    job_in.job   = in.job;
    job_in.half  = in.half;
    job_in.rows  = in.rows;
    job_in.cols  = in.cols;
    job_in.cause = in.cause;
  end

  // Nothing is accepted while the unit is in reset.
  assign in.ready = rst_n && !job_full;

  rdm_dec_queue #(
      .DEPTH(JOB_DEPTH),
      .WIDTH($bits(job_t))
  ) u_job_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (in.valid && rst_n),
      .push_data (job_in),
      .full      (job_full),
      .pop       (job_pop),
      .head_valid(job_valid),
      .head_data (job_head),
      .overflow  (job_overflow)
  );

  // BLOCK READER
  // A BLOCK starts when its survivor bank has been released by the traceback, and every job
  // enters the trace queue as it starts, so markers keep their place between the blocks.
  trace_job_t trace_in;
  logic       trace_full;
  logic       trace_pop;
  logic       trace_valid;
  trace_job_t trace_head;
  logic       trace_overflow;

  logic                      reading;
  logic                      write_bank;
  logic        [        1:0] bank_busy;
  logic        [        1:0] bank_ready;
  logic        [ STEP_W-1:0] bank_last_step[2];
  logic        [SHAPE_W-2:0] last_row;
  logic        [SHAPE_W-2:0] last_col;
  logic        [INDEX_W-1:0] row;
  logic        [INDEX_W-1:0] col;
  logic        [ STEP_W-1:0] step;
  logic        [   CH_W-1:0] read_ch;
  logic                      read_half;
  logic                      job_is_block;
  logic                      start;
  logic                      last_read;
  step_token_t               step_token;

  assign job_is_block = is_block(job_head.hdr.kind, job_head.job);
  assign start = !reading && job_valid && !trace_full && (!job_is_block || !bank_busy[write_bank]);
  assign job_pop = start;
  assign last_read = reading && row == last_row && col == last_col;

  always_comb begin
    trace_in.hdr   = job_head.hdr;
    trace_in.job   = job_head.job;
    trace_in.cause = job_head.cause;
    trace_in.bank  = write_bank;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading    <= 1'b0;
      write_bank <= 1'b0;
    end else if (start && job_is_block) begin
      reading <= 1'b1;
    end else if (last_read) begin
      reading    <= 1'b0;
      write_bank <= !write_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      read_ch   <= job_head.hdr.ch;
      read_half <= job_head.half;
      last_row  <= INDEX_W'(job_head.rows - 1'b1);
      last_col  <= INDEX_W'(job_head.cols - 1'b1);
      row       <= '0;
      col       <= '0;
      step      <= '0;
    end else if (reading) begin
      step <= step + 1'b1;
      if (col == last_col) begin
        col <= '0;
        row <= row + 1'b1;
      end else begin
        col <= col + 1'b1;
      end
    end
  end

  assign dil.en   = reading;
  assign dil.ch   = read_ch;
  assign dil.half = read_half;
  assign dil.row  = row;
  assign dil.col  = col;

  always_comb begin
    step_token.first = step == '0;
    step_token.last  = last_read;
    step_token.bank  = write_bank;
    step_token.step  = step;
  end

  // TRACE QUEUE
  rdm_dec_queue #(
      .DEPTH(TRACE_DEPTH),
      .WIDTH($bits(trace_job_t))
  ) u_trace_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (start),
      .push_data (trace_in),
      .full      (trace_full),
      .pop       (trace_pop),
      .head_valid(trace_valid),
      .head_data (trace_head),
      .overflow  (trace_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow.dec_flag <= 1'b0;
    end else begin
      overflow.dec_flag <= job_overflow || trace_overflow;
    end
  end

  // METRICS AND ACS
  logic                   surv_wr_en;
  logic [SURV_ADDR_W-1:0] surv_wr_addr;
  logic [     SURV_W-1:0] surv_wr_data;
  logic                   block_done;
  logic                   block_bank;
  logic [     STEP_W-1:0] block_last_step;

  rdm_dec_acs u_acs (
      .clk            (clk),
      .rst_n          (rst_n),
      .step_valid     (reading),
      .step           (step_token),
      .dil_data       (dil.data),
      .surv_wr_en     (surv_wr_en),
      .surv_wr_addr   (surv_wr_addr),
      .surv_wr_data   (surv_wr_data),
      .block_done     (block_done),
      .block_bank     (block_bank),
      .block_last_step(block_last_step)
  );

  // SURVIVOR STORE
  logic                   surv_rd_en;
  logic [SURV_ADDR_W-1:0] surv_rd_addr;
  logic [     SURV_W-1:0] surv_rd_data;

  rdm_ram_2p #(
      .DEPTH  (SURV_DEPTH),
      .WIDTH  (SURV_W),
      .OUT_REG(1'b1)
  ) u_survivors (
      .clk    (clk),
      .wr_en  (surv_wr_en),
      .wr_addr(surv_wr_addr),
      .wr_data(surv_wr_data),
      .rd_en  (surv_rd_en),
      .rd_addr(surv_rd_addr),
      .rd_data(surv_rd_data)
  );

  // BANK HANDOVER
  logic bank_take;
  logic bank_release;
  logic release_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_busy  <= '0;
      bank_ready <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if (start && job_is_block && write_bank == 1'(index)) begin
          bank_busy[index] <= 1'b1;
        end else if (bank_release && release_bank == 1'(index)) begin
          bank_busy[index] <= 1'b0;
        end
        if (block_done && block_bank == 1'(index)) begin
          bank_ready[index] <= 1'b1;
        end else if (bank_take && trace_head.bank == 1'(index)) begin
          bank_ready[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (block_done) begin
      bank_last_step[block_bank] <= block_last_step;
    end
  end

  // TRACEBACK AND OUTPUT
  rdm_dec_traceback u_traceback (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_valid     (trace_valid),
      .job           (trace_head),
      .job_pop       (trace_pop),
      .bank_ready    (bank_ready),
      .bank_last_step(bank_last_step),
      .bank_take     (bank_take),
      .bank_release  (bank_release),
      .release_bank  (release_bank),
      .surv_rd_en    (surv_rd_en),
      .surv_rd_addr  (surv_rd_addr),
      .surv_rd_data  (surv_rd_data),
      .out_valid     (out.valid),
      .out_ready     (out.ready),
      .out_hdr       (out.hdr),
      .out_item      (out.item),
      .out_bits      (out.bits),
      .out_fade      (out.fade),
      .out_mismatch  (out.mismatch),
      .out_cause     (out.cause)
  );

endmodule

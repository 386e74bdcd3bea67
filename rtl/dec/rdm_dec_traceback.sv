// Two-pass traceback with segment reversal, and the output item registers.
module rdm_dec_traceback
  import rdm_pkg::*;
  import rdm_dec_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs in arrival order
    input  logic       job_valid,
    input  trace_job_t job,
    output logic       job_pop,

    // Survivor banks
    input logic [1:0] bank_ready,  // the block in the bank has finished its steps
    input logic [STEP_W-1:0] bank_last_step[2],
    output logic bank_take,  // the traceback starts on job.bank
    output logic bank_release,  // the last survivor read of the bank is issued
    output logic release_bank,
    output logic surv_rd_en,
    output logic [SURV_ADDR_W-1:0] surv_rd_addr,
    input logic [SURV_W-1:0] surv_rd_data,  // two cycles after surv_rd_en

    // Decoder output
    output logic             out_valid,
    input  logic             out_ready,
    output item_hdr_t        out_hdr,
    output oitem_e           out_item,
    output logic       [1:0] out_bits,
    output logic             out_fade,
    output logic             out_mismatch,
    output end_cause_e       out_cause
);

  // Entry of the segment reversal buffer
  typedef struct packed {
    logic               mismatch;
    logic               fade;
    logic [INPUT_W-1:0] bits;
  } decoded_t;

  typedef struct packed {
    item_hdr_t          hdr;
    oitem_e             item;
    logic [INPUT_W-1:0] bits;
    logic               fade;
    logic               mismatch;
    end_cause_e         cause;
  } out_entry_t;

  typedef enum logic [1:0] {
    TB_IDLE,
    TB_LOCATE,
    TB_SEGMENT,
    TB_DRAIN
  } tb_state_e;

  // SEQUENCER
  tb_state_e state;
  logic bank;
  logic [STEP_W-1:0] last_step;
  item_hdr_t block_hdr;
  logic [STEP_W-1:0] read_step;  // next survivor read
  logic [SEG_W-1:0] segment;  // segment read by the second pass
  logic segment_open;  // its first read has been issued
  logic fill_bank;  // reversal bank of that segment
  logic [STEP_W-1:0] emit_last;  // last step with a PAY item, R·C − 3

  logic room;
  logic start_marker;
  logic start_block;
  logic issue;
  trace_token_t token;
  logic segment_start;
  logic [STEP_W-1:0] segment_first;
  logic [SEG_W-1:0] last_segment;
  logic segment_done;
  logic final_read;

  // REVERSAL BUFFER
  logic [1:0] reversal_busy;  // claimed by a segment until its last item is read
  logic [1:0] reversal_full;  // every entry of the segment is written
  logic [INDEX_W-1:0] reversal_end[2];
  logic send_bank;
  logic [INDEX_W-1:0] send_index;
  logic send;
  logic send_last;
  logic send_pending;
  decoded_t send_data;

  // OUTPUT REGISTERS
  out_entry_t out_entry;
  out_entry_t spare_entry;
  logic spare_valid;
  out_entry_t arrival;
  logic arrival_valid;
  logic out_pop;
  logic [1:0] held;

  // One item a cycle leaves while ready is high. The spare register takes the item whose read
  // or marker was started before a stall was seen.
  assign out_pop = out_valid && out_ready;
  assign held = 2'(out_valid) + 2'(spare_valid) + 2'(send_pending);
  assign room = held - 2'(out_pop) <= 2'd1;

  assign start_marker = state == TB_IDLE && job_valid && !is_block(
      job.hdr.kind, job.job
  ) && room && !send_pending;
  assign start_block = state == TB_IDLE && job_valid && is_block(
      job.hdr.kind, job.job
  ) && bank_ready[job.bank];
  assign job_pop = start_marker || start_block;
  assign bank_take = start_block;
  assign last_segment = emit_last[STEP_W-1-:SEG_W];
  assign segment_first = (segment == last_step[STEP_W-1-:SEG_W]) ? last_step : {segment, 4'hF};
  assign segment_start = state == TB_SEGMENT && !segment_open && !reversal_busy[fill_bank];

  // READ ISSUE
  always_comb begin
    issue           = 1'b0;
    token           = '0;
    token.fill_bank = fill_bank;
    token.emit_end  = (segment == last_segment) ? emit_last[INDEX_W-1:0] : INDEX_W'(SEG_LEN - 1);

    case (state)
      TB_LOCATE: begin
        issue           = 1'b1;
        token.locate    = 1'b1;
        token.from_zero = read_step == last_step;
        token.step      = read_step;
      end
      TB_SEGMENT: begin
        // Segment 0 follows the first pass directly, whose last read leaves its start state.
        if (segment_start) begin
          issue             = 1'b1;
          token.from_zero   = segment_first == last_step;
          token.from_record = segment_first != last_step && segment != '0;
          token.step        = segment_first;
        end else if (segment_open) begin
          issue      = 1'b1;
          token.step = read_step;
        end
      end
      default: begin
      end
    endcase
  end

  assign segment_done = state == TB_SEGMENT && issue && token.step[INDEX_W-1:0] == '0;
  assign final_read   = segment_done && segment == last_segment;
  assign surv_rd_en   = issue;
  assign surv_rd_addr = {bank, token.step};
  assign bank_release = final_read;
  assign release_bank = bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= TB_IDLE;
      segment_open  <= 1'b0;
      fill_bank     <= 1'b0;
      reversal_busy <= '0;
    end else begin
      case (state)
        TB_IDLE: begin
          if (start_block) begin
            segment_open <= 1'b0;
            if (bank_last_step[job.bank][STEP_W-1-:SEG_W] != '0) begin
              state <= TB_LOCATE;
            end else begin
              state <= TB_SEGMENT;
            end
          end
        end
        TB_LOCATE: begin
          if (read_step == STEP_W'(SEG_LEN)) begin
            state <= TB_SEGMENT;
          end
        end
        TB_SEGMENT: begin
          if (segment_done) begin
            segment_open <= 1'b0;
            fill_bank    <= !fill_bank;
            if (final_read) begin
              state <= TB_DRAIN;
            end
          end else if (segment_start) begin
            segment_open <= 1'b1;
          end
        end
        default: begin
          if (reversal_busy == '0 && !send_pending) begin
            state <= TB_IDLE;
          end
        end
      endcase

      for (int buffer = 0; buffer < 2; buffer++) begin
        if (segment_start && fill_bank == 1'(buffer)) begin
          reversal_busy[buffer] <= 1'b1;
        end else if (send_last && send_bank == 1'(buffer)) begin
          reversal_busy[buffer] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_block) begin
      bank      <= job.bank;
      last_step <= bank_last_step[job.bank];
      emit_last <= bank_last_step[job.bank] - STEP_W'(2);
      block_hdr <= job.hdr;
      read_step <= bank_last_step[job.bank];
      segment   <= '0;
    end else if (issue) begin
      read_step <= token.step - 1'b1;
      if (segment_done) begin
        segment <= segment + 1'b1;
      end
    end
  end

  // STATE RECURSION
  // Reads return in issue order two cycles later. The start state of segment j is the state
  // before step 16·(j + 1), recorded by the first pass.
  logic                       trace_valid    [2];
  trace_token_t               trace_token    [2];
  logic         [STATE_W-1:0] trace_state;
  logic         [STATE_W-1:0] recorded_state;
  logic         [STATE_W-1:0] current_state;
  logic         [INPUT_W-1:0] trace_input;
  logic         [STATE_W-1:0] prior_state;
  logic         [POINT_W-1:0] decoded_point;
  logic         [POINT_W-1:0] hard_point;
  logic                       symbol_fade;
  logic                       arrive_valid;
  trace_token_t               arrive;
  logic                       record_write;
  logic                       reversal_write;
  logic                       segment_filled;

  assign arrive_valid = trace_valid[1];
  assign arrive       = trace_token[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trace_valid[0] <= 1'b0;
      trace_valid[1] <= 1'b0;
    end else begin
      trace_valid[0] <= issue;
      trace_valid[1] <= trace_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    trace_token[0] <= token;
    trace_token[1] <= trace_token[0];
  end

  always_comb begin
    if (arrive.from_zero) begin
      current_state = '0;
    end else if (arrive.from_record) begin
      current_state = recorded_state;
    end else begin
      current_state = trace_state;
    end
    trace_input   = surv_rd_data[current_state*INPUT_W+:INPUT_W];
    prior_state   = pred_state(current_state, trace_input);
    decoded_point = branch_point(current_state[STATE_W-1], trace_input);
    hard_point    = surv_rd_data[DECISION_W+:POINT_W];
    symbol_fade   = surv_rd_data[DECISION_W+POINT_W];
  end

  always_ff @(posedge clk) begin
    if (arrive_valid) begin
      trace_state <= prior_state;
    end
  end

  assign record_write   = arrive_valid && arrive.locate && arrive.step[INDEX_W-1:0] == '0;
  assign reversal_write = arrive_valid && !arrive.locate;
  assign segment_filled = reversal_write && arrive.step[INDEX_W-1:0] == '0;

  // Segment start states are read one cycle ahead of the survivor word.
  rdm_ram_2p #(
      .DEPTH(1 << SEG_W),
      .WIDTH(STATE_W)
  ) u_segment_state (
      .clk    (clk),
      .wr_en  (record_write),
      .wr_addr(arrive.step[STEP_W-1-:SEG_W] - 1'b1),
      .wr_data(prior_state),
      .rd_en  (trace_valid[0] && trace_token[0].from_record),
      .rd_addr(trace_token[0].step[STEP_W-1-:SEG_W]),
      .rd_data(recorded_state)
  );

  rdm_ram_2p #(
      .DEPTH(2 * SEG_LEN),
      .WIDTH($bits(decoded_t))
  ) u_reversal (
      .clk    (clk),
      .wr_en  (reversal_write),
      .wr_addr({arrive.fill_bank, arrive.step[INDEX_W-1:0]}),
      .wr_data({decoded_point != hard_point, symbol_fade, trace_input}),
      .rd_en  (send),
      .rd_addr({send_bank, send_index}),
      .rd_data(send_data)
  );

  always_ff @(posedge clk) begin
    if (segment_filled) begin
      reversal_end[arrive.fill_bank] <= arrive.emit_end;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reversal_full <= '0;
    end else begin
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (segment_filled && arrive.fill_bank == 1'(buffer)) begin
          reversal_full[buffer] <= 1'b1;
        end else if (send_last && send_bank == 1'(buffer)) begin
          reversal_full[buffer] <= 1'b0;
        end
      end
    end
  end

  // FORWARD SEND
  assign send      = reversal_full[send_bank] && room;
  assign send_last = send && send_index == reversal_end[send_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_bank    <= 1'b0;
      send_index   <= '0;
      send_pending <= 1'b0;
    end else begin
      send_pending <= send;
      if (send_last) begin
        send_bank  <= !send_bank;
        send_index <= '0;
      end else if (send) begin
        send_index <= send_index + 1'b1;
      end
    end
  end

  // OUTPUT REGISTERS
  always_comb begin
    arrival_valid = send_pending || start_marker;
    arrival       = '0;
    if (send_pending) begin
      arrival.hdr      = block_hdr;
      arrival.item     = OITEM_PAY;
      arrival.bits     = send_data.bits;
      arrival.fade     = send_data.fade;
      arrival.mismatch = send_data.mismatch;
    end else begin
      // An APPLY marker leaves with item, cause and payload fields zero.
      arrival.hdr = job.hdr;
      if (job.hdr.kind == KIND_DATA) begin
        arrival.item  = oitem_e'(job.job);
        arrival.cause = job.cause;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
    end else if (out_valid && !out_ready) begin
      spare_valid <= spare_valid || arrival_valid;
    end else if (spare_valid) begin
      spare_valid <= arrival_valid;
    end else begin
      out_valid <= arrival_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (out_valid && !out_ready) begin
      if (arrival_valid) begin
        spare_entry <= arrival;
      end
    end else if (spare_valid) begin
      out_entry <= spare_entry;
      if (arrival_valid) begin
        spare_entry <= arrival;
      end
    end else if (arrival_valid) begin
      out_entry <= arrival;
    end
  end

  assign out_hdr      = out_entry.hdr;
  assign out_item     = out_entry.item;
  assign out_bits     = out_entry.bits;
  assign out_fade     = out_entry.fade;
  assign out_mismatch = out_entry.mismatch;
  assign out_cause    = out_entry.cause;

endmodule

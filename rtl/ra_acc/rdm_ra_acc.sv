// Acceptor: judges each decoded burst and replays accepted ones to the output unit.
module rdm_ra_acc #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic                 clk,
    input logic                 rst_n,
          rdm_dec_out_if.sink   dec,
          rdm_dec_out_if.source out,
          rdm_ra_acc_if.acc     acc,
          rdm_ra_can_if.acc     can,
          rdm_ra_evt_if.acc     evt
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;

  localparam int unsigned ITEMS_MAX = PAYLOAD_W / 2;  // PAY items the bit store holds
  localparam int unsigned ITEM_W = $clog2(ITEMS_MAX);
  localparam int unsigned ITEM_CNT_W = ITEM_W + 1;
  localparam int unsigned INFO_ITEMS = INFO_WORDS * 16;
  localparam int unsigned ENTRY_W = $clog2(RESOLVED_MAX);
  localparam int unsigned ENTRY_CNT_W = ENTRY_W + 1;
  localparam int unsigned KEY_W = HEADER_W + CRC_W;
  localparam int unsigned CAR_IDX_W = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1;
  localparam int unsigned RC_W = 10;  // rows times cols
  localparam int unsigned SLOT_START_W = SLOT_W + LS_W;  // slot start in symbols

  typedef enum logic [1:0] {
    A_IDLE,
    A_COLLECT,
    A_JUDGE,
    A_REPLAY
  } acc_state_e;

  typedef enum logic [2:0] {
    R_OPEN,
    R_INFO,
    R_PAY,
    R_CLOSE,
    R_DONE
  } replay_e;

  acc_state_e state;

  // CANDIDATE CONTEXT
  logic [CAR_W-1:0] car;
  logic [CAR_IDX_W-1:0] car_idx;
  logic [FRAME_NUM_W-1:0] number;
  logic [SLOT_W-1:0] slot;
  logic [IMAX_W-1:0] pass;
  logic [POS_W-1:0] cand_pos;
  logic signed [FREQ_W-1:0] cand_freq;
  logic [1:0] replicas;
  logic [NS_W-1:0] num_slots;
  logic [RC_W-1:0] rc;
  logic [SLOT_START_W-1:0] slot_start;
  logic context_fresh;  // rc and slot_start are computed in the cycle after start

  // Geometry is taken at start and multiplied a cycle later, off the start path
  logic [4:0] rows;
  logic [4:0] cols;
  logic [LS_W-1:0] slot_len;

  assign car_idx = (NUM_CAR > 1) ? car[CAR_IDX_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      context_fresh <= 1'b0;
    end else begin
      context_fresh <= acc.start;
    end
  end

  always_ff @(posedge clk) begin
    if (acc.start) begin
      car       <= acc.car;
      number    <= acc.number;
      slot      <= acc.slot;
      pass      <= acc.pass;
      cand_pos  <= acc.cand.pos;
      cand_freq <= acc.cand.freq;
      replicas  <= acc.cfg.replicas;
      num_slots <= acc.cfg.num_slots;
      rows      <= acc.cfg.rows;
      cols      <= acc.cfg.cols;
      slot_len  <= acc.cfg.slot_len;
    end
    if (context_fresh) begin
      rc         <= RC_W'(rows) * RC_W'(cols);
      slot_start <= SLOT_START_W'(slot) * SLOT_START_W'(slot_len);
    end
  end

  // DECODER INPUT
  logic take;
  logic take_open;
  logic take_pay;
  logic take_close;

  assign dec.ready  = rst_n && (state == A_IDLE || state == A_COLLECT);
  assign take       = dec.valid && dec.ready && state == A_COLLECT;
  assign take_open  = take && dec.item == OITEM_OPEN;
  assign take_pay   = take && dec.item == OITEM_PAY;
  assign take_close = take && dec.item == OITEM_CLOSE;

  // BURST STORE AND CRC
  logic [PAYLOAD_W-1:0] payload;
  logic [ITEMS_MAX-1:0] pay_fade;
  logic [ITEMS_MAX-1:0] pay_mismatch;
  logic [ITEM_CNT_W-1:0] items;
  logic [CRC_W-1:0] crc;
  logic [CRC_W-1:0] crc_field;  // last 16 bits received, first in bit 15

  function automatic logic [CRC_W-1:0] crc_bit(logic [CRC_W-1:0] state_in, logic x);
    logic feedback;
    feedback = state_in[CRC_W-1] ^ x;
    return {state_in[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
  endfunction

  always_ff @(posedge clk) begin
    if (take_open) begin
      payload      <= '0;
      pay_fade     <= '0;
      pay_mismatch <= '0;
      items        <= '0;
      crc          <= CRC_INIT;
      crc_field    <= '0;
    end else if (take_pay) begin
      if (!items[ITEM_W]) begin
        payload[2*items[ITEM_W-1:0]+:2] <= dec.bits;
        pay_fade[items[ITEM_W-1:0]]     <= dec.fade;
        pay_mismatch[items[ITEM_W-1:0]] <= dec.mismatch;
        items                           <= items + 1'b1;
      end
      crc       <= crc_bit(crc_bit(crc, dec.bits[0]), dec.bits[1]);
      crc_field <= {crc_field[CRC_W-3:0], dec.bits[0], dec.bits[1]};
    end
  end

  assign can.bits = payload;

  // HEADER CHECK
  ra_header_t header;
  logic own_lo;
  logic own_hi;
  logic header_ok;
  logic [SLOT_W-1:0] twin;

  assign header = ra_header_t'(payload[HEADER_W-1:0]);
  assign own_lo = header.slot_lo == slot;
  assign own_hi = header.slot_hi == slot;
  assign twin   = own_lo ? header.slot_hi : header.slot_lo;

  always_comb begin
    header_ok = header.replicas == replicas && (own_lo || own_hi);
    if (replicas == 2'd2) begin
      header_ok = header_ok && header.slot_lo != header.slot_hi &&
          NS_W'(header.slot_lo) < num_slots && NS_W'(header.slot_hi) < num_slots;
    end else begin
      header_ok = header_ok && header.slot_lo == header.slot_hi;
    end
  end

  // RESOLVED TABLES
  logic [KEY_W-1:0] key;
  logic [KEY_W-1:0] table_key[NUM_CAR][RESOLVED_MAX];
  logic [RESOLVED_MAX-1:0] table_valid[NUM_CAR];
  logic [ENTRY_CNT_W-1:0] table_count[NUM_CAR];
  logic [RESOLVED_MAX-1:0] match;
  logic table_write;
  logic [CAR_IDX_W-1:0] start_idx;

  assign key       = {payload[HEADER_W-1:0], crc_field};
  assign start_idx = (NUM_CAR > 1) ? acc.car[CAR_IDX_W-1:0] : '0;

  // The carrier's table is selected with constant indices, then compared entry by entry.
  logic [KEY_W-1:0] sel_key[RESOLVED_MAX];
  logic [RESOLVED_MAX-1:0] sel_valid;
  logic sel_full;

  always_comb begin
    sel_key   = table_key[0];
    sel_valid = table_valid[0];
    sel_full  = table_count[0][ENTRY_W];
    for (int c = 1; c < NUM_CAR; c++) begin
      if (car_idx == CAR_IDX_W'(c)) begin
        sel_key   = table_key[c];
        sel_valid = table_valid[c];
        sel_full  = table_count[c][ENTRY_W];
      end
    end
    for (int i = 0; i < RESOLVED_MAX; i++) begin
      match[i] = sel_valid[i] && sel_key[i] == key;
    end
  end

  for (genvar c = 0; c < NUM_CAR; c++) begin : g_table
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        table_valid[c] <= '0;
        table_count[c] <= '0;
      end else if (acc.frame_start && start_idx == CAR_IDX_W'(c)) begin
        table_valid[c] <= '0;
        table_count[c] <= '0;
      end else if (table_write && car_idx == CAR_IDX_W'(c)) begin
        table_valid[c][table_count[c][ENTRY_W-1:0]] <= 1'b1;
        table_count[c]                              <= table_count[c] + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (table_write && car_idx == CAR_IDX_W'(c)) begin
        table_key[c][table_count[c][ENTRY_W-1:0]] <= key;
      end
    end
  end

  // JUDGEMENT
  // Checks are registered in the CLOSE cycle and combined in the next.
  logic crc_ok_q;
  logic header_ok_q;
  logic dup_q;
  logic two_q;
  logic [SLOT_W-1:0] twin_q;
  logic [FRAME_NUM_W-1:0] pos_rel_q;
  acc_outcome_e outcome;

  always_ff @(posedge clk) begin
    if (state == A_COLLECT) begin
      crc_ok_q    <= crc == '0;
      header_ok_q <= header_ok;
      dup_q       <= |match;
      two_q       <= replicas == 2'd2;
      twin_q      <= twin;
      pos_rel_q   <= FRAME_NUM_W'(cand_pos - {slot_start, POS_FRAC_W'(0)});
    end
  end

  always_comb begin
    if (!crc_ok_q) begin
      outcome = ACC_CRC;
    end else if (!header_ok_q) begin
      outcome = ACC_HEADER;
    end else if (dup_q) begin
      outcome = ACC_DUP;
    end else begin
      outcome = ACC_OK;
    end
  end

  assign table_write = state == A_JUDGE && outcome == ACC_OK && !sel_full;

  // REPLAY
  replay_e replay;
  logic [ITEM_W:0] replay_index;
  logic [ITEM_W:0] pay_last;
  logic [2*INFO_ITEMS-1:0] info;
  logic load;
  logic close_taken;

  assign pay_last = (ITEM_W + 1)'(rc - 3'd3);
  assign info = {cand_freq, pos_rel_q, pass, header.slot_hi, header.slot_lo, slot, number};
  assign load = state == A_REPLAY && replay != R_DONE && (!out.valid || out.ready);
  assign close_taken = out.valid && out.ready && out.item == OITEM_CLOSE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replay <= R_DONE;
    end else if (state == A_JUDGE) begin
      replay       <= R_OPEN;
      replay_index <= '0;
    end else if (load) begin
      unique case (replay)
        R_OPEN: begin
          replay <= R_INFO;
        end
        R_INFO: begin
          if (replay_index == (ITEM_W + 1)'(INFO_ITEMS - 1)) begin
            replay       <= R_PAY;
            replay_index <= '0;
          end else begin
            replay_index <= replay_index + 1'b1;
          end
        end
        R_PAY: begin
          if (replay_index == pay_last) begin
            replay <= R_CLOSE;
          end
          replay_index <= replay_index + 1'b1;
        end
        R_CLOSE: begin
          replay <= R_DONE;
        end
        default: begin
          replay <= R_DONE;
        end
      endcase
    end
  end

  // OUTPUT REGISTER
  logic out_valid;
  item_hdr_t out_hdr;
  oitem_e out_item;
  logic [1:0] out_bits;
  logic out_fade;
  logic out_mismatch;
  logic [ITEM_W-1:0] pay_index;

  assign pay_index = replay_index[ITEM_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (load) begin
      out_valid <= 1'b1;
    end else if (out.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_hdr.ch    <= CH_W'(car);
      out_hdr.kind  <= KIND_DATA;
      out_hdr.flush <= 1'b0;
      out_hdr.stamp <= STAMP_W'(number);
      out_bits      <= '0;
      out_fade      <= 1'b0;
      out_mismatch  <= 1'b0;
      unique case (replay)
        R_OPEN: begin
          out_item <= OITEM_OPEN;
        end
        R_INFO: begin
          out_item <= OITEM_PAY;
          out_bits <= info[2*replay_index[$clog2(INFO_ITEMS)-1:0]+:2];
        end
        R_PAY: begin
          out_item     <= OITEM_PAY;
          out_bits     <= payload[2*pay_index+:2];
          out_fade     <= pay_fade[pay_index];
          out_mismatch <= pay_mismatch[pay_index];
        end
        default: begin
          out_item <= OITEM_CLOSE;
        end
      endcase
    end
  end

  assign out.valid    = out_valid;
  assign out.hdr      = out_hdr;
  assign out.item     = out_item;
  assign out.bits     = out_bits;
  assign out.fade     = out_fade;
  assign out.mismatch = out_mismatch;
  assign out.cause    = END_NORMAL;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= A_IDLE;
    end else begin
      unique case (state)
        A_IDLE: begin
          if (acc.start) begin
            state <= A_COLLECT;
          end
        end
        A_COLLECT: begin
          if (take_close) begin
            state <= A_JUDGE;
          end
        end
        A_JUDGE: begin
          state <= (outcome == ACC_OK) ? A_REPLAY : A_IDLE;
        end
        A_REPLAY: begin
          if (close_taken) begin
            state <= A_IDLE;
          end
        end
        default: begin
          state <= A_IDLE;
        end
      endcase
    end
  end

  // RESULT AND EVENT
  logic result;
  acc_outcome_e result_outcome;
  logic result_twin_valid;
  logic [SLOT_W-1:0] result_twin;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result <= 1'b0;
    end else begin
      result <= (state == A_JUDGE && outcome != ACC_OK) || (state == A_REPLAY && close_taken);
    end
    if (state == A_JUDGE) begin
      result_outcome    <= outcome;
      result_twin_valid <= outcome == ACC_OK && two_q;
      result_twin       <= twin_q;
    end
  end

  assign acc.result     = result;
  assign acc.outcome    = result_outcome;
  assign acc.twin_valid = result_twin_valid;
  assign acc.twin_slot  = result_twin;

  assign evt.accept_valid   = result;
  assign evt.accept_car     = car;
  assign evt.accept_outcome = result_outcome;

endmodule

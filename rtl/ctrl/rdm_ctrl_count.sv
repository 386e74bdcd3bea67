// One bank of per-channel 32-bit event counters with host read and clear.
module rdm_ctrl_count #(
  parameter int unsigned NUM_CH = 48,
  localparam int unsigned IDX_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             event_valid,
  input  logic [IDX_W-1:0] event_ch,
  input  logic             op_valid,     // host read or clear, takes the slot first
  input  logic             op_clear,
  input  logic [IDX_W-1:0] op_ch,
  output logic [31:0]      op_rdata,     // three cycles after op_valid
  output logic             overflow
);

  typedef enum logic [1:0] {
    SLOT_NONE  = 2'd0,
    SLOT_INC   = 2'd1,
    SLOT_CLEAR = 2'd2,
    SLOT_READ  = 2'd3
  } slot_e;

  // Each byte adds its own carry, an AND of the bytes below it, because a
  // plain 32-bit add is built as one ripple chain behind the forward select.
  function automatic logic [31:0] increment(logic [31:0] value);
    logic [31:0] low_mask;
    for (int unsigned index = 0; index < 4; index++) begin
      low_mask = (32'(1) << (index * 8)) - 1'b1;
      increment[index*8+:8] = value[index*8+:8] + 8'((value & low_mask) == low_mask);
    end
  endfunction

  // INPUT REGISTERS
  // Events and host operations are registered alike, which keeps their order
  // and takes the APB decode off the RAM read address.
  logic             in_event_valid;
  logic [IDX_W-1:0] in_event_ch;
  logic             in_op_valid;
  logic             in_op_clear;
  logic [IDX_W-1:0] in_op_ch;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_event_valid <= 1'b0;
      in_op_valid    <= 1'b0;
    end else begin
      in_event_valid <= event_valid;
      in_op_valid    <= op_valid;
    end
    in_event_ch <= event_ch;
    in_op_clear <= op_clear;
    in_op_ch    <= op_ch;
  end

  // SLOT
  // A host operation delays an event by one cycle. Host operations are at
  // least three cycles apart, so one held event is enough.
  logic             held_valid;
  logic [IDX_W-1:0] held_ch;
  slot_e            slot;
  logic [IDX_W-1:0] slot_ch;

  always_comb begin
    slot    = SLOT_NONE;
    slot_ch = in_event_ch;
    if (in_op_valid) begin
      slot    = in_op_clear ? SLOT_CLEAR : SLOT_READ;
      slot_ch = in_op_ch;
    end else if (held_valid) begin
      slot    = SLOT_INC;
      slot_ch = held_ch;
    end else if (in_event_valid) begin
      slot = SLOT_INC;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= (held_valid && in_op_valid) || (in_event_valid && (in_op_valid || held_valid));
    end
    if (in_event_valid && !(held_valid && in_op_valid)) begin
      held_ch <= in_event_ch;
    end
  end

  assign overflow = in_event_valid && in_op_valid && held_valid;

  // READ, MODIFY, WRITE
  // The forward hit and the written bit are looked up in the slot cycle and
  // registered, so that only a short select and the increment sit in front
  // of the RAM write.
  slot_e             e1_slot;
  logic [IDX_W-1:0]  e1_ch;
  logic              e1_forward;  // the previous update wrote this channel
  logic              e1_written;
  logic [31:0]       ram_rdata;
  logic              wr_en;
  logic [31:0]       wr_data;
  logic [31:0]       fwd_data;
  logic [NUM_CH-1:0] written;     // counters written since reset; others read as zero
  logic [31:0]       value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_slot    <= SLOT_NONE;
      e1_forward <= 1'b0;
      e1_written <= 1'b0;
    end else begin
      e1_slot    <= slot;
      e1_forward <= wr_en && (e1_ch == slot_ch);
      e1_written <= written[slot_ch];
    end
    e1_ch <= slot_ch;
  end

  always_comb begin
    value = '0;
    if (e1_forward) begin
      value = fwd_data;
    end else if (e1_written) begin
      value = ram_rdata;
    end
  end

  assign wr_en   = (e1_slot == SLOT_INC) || (e1_slot == SLOT_CLEAR);
  assign wr_data = (e1_slot == SLOT_INC) ? increment(value) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (wr_en) begin
      written[e1_ch] <= 1'b1;
    end
    fwd_data <= wr_data;
    if (e1_slot == SLOT_READ) begin
      op_rdata <= value;
    end
  end

  rdm_ram_2p #(
    .DEPTH          (NUM_CH),
    .WIDTH          (32),
    .ALLOW_COLLISION(1'b1)
  ) u_count (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(e1_ch),
    .wr_data(wr_data),
    .rd_en  (slot != SLOT_NONE),
    .rd_addr(slot_ch),
    .rd_data(ram_rdata)
  );

endmodule

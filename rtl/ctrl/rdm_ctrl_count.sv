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
  output logic [31:0]      op_rdata,     // two cycles after op_valid
  output logic             overflow
);

  typedef enum logic [1:0] {
    SLOT_NONE  = 2'd0,
    SLOT_INC   = 2'd1,
    SLOT_CLEAR = 2'd2,
    SLOT_READ  = 2'd3
  } slot_e;

  // SLOT
  // A host operation delays an event by one cycle. Host operations are at
  // least three cycles apart, so one held event is enough.
  logic             held_valid;
  logic [IDX_W-1:0] held_ch;
  slot_e            slot;
  logic [IDX_W-1:0] slot_ch;

  always_comb begin
    slot    = SLOT_NONE;
    slot_ch = event_ch;
    if (op_valid) begin
      slot    = op_clear ? SLOT_CLEAR : SLOT_READ;
      slot_ch = op_ch;
    end else if (held_valid) begin
      slot    = SLOT_INC;
      slot_ch = held_ch;
    end else if (event_valid) begin
      slot = SLOT_INC;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= (held_valid && op_valid) || (event_valid && (op_valid || held_valid));
    end
    if (event_valid && !(held_valid && op_valid)) begin
      held_ch <= event_ch;
    end
  end

  assign overflow = event_valid && op_valid && held_valid;

  // READ, MODIFY, WRITE
  slot_e             e1_slot;
  logic [IDX_W-1:0]  e1_ch;
  logic [31:0]       ram_rdata;
  logic              wr_en;
  logic [31:0]       wr_data;
  logic              fwd_valid;
  logic [IDX_W-1:0]  fwd_ch;
  logic [31:0]       fwd_data;
  logic [NUM_CH-1:0] written;     // counters written since reset; others read as zero
  logic [31:0]       value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e1_slot <= SLOT_NONE;
    end else begin
      e1_slot <= slot;
    end
    e1_ch <= slot_ch;
  end

  always_comb begin
    value = '0;
    if (fwd_valid && fwd_ch == e1_ch) begin
      value = fwd_data;
    end else if (written[e1_ch]) begin
      value = ram_rdata;
    end
  end

  assign wr_en   = (e1_slot == SLOT_INC) || (e1_slot == SLOT_CLEAR);
  assign wr_data = (e1_slot == SLOT_INC) ? value + 1'b1 : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_valid <= 1'b0;
      written   <= '0;
    end else begin
      fwd_valid <= wr_en;
      if (wr_en) begin
        written[e1_ch] <= 1'b1;
      end
    end
    fwd_ch   <= e1_ch;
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

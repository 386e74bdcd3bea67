// One bank of per-channel 32-bit event counters with host read and clear.
module rdm_ctrl_count #(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned IDX_W  = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             event_valid,
    input  logic [IDX_W-1:0] event_ch,
    input  logic             op_valid,     // host read or clear
    input  logic             op_clear,
    input  logic [IDX_W-1:0] op_ch,
    output logic [     31:0] op_rdata,     // three cycles after op_valid
    output logic             overflow
);

  // The low byte of every counter is a flop that counts each event at once.
  // Only its carries go through the RAM, at most one per 256 events of a
  // channel, so events every cycle never wait behind host operations.
  localparam int unsigned LOW_W = 8;
  localparam int unsigned HIGH_W = 32 - LOW_W;

  typedef enum logic [1:0] {
    SLOT_NONE  = 2'd0,
    SLOT_CARRY = 2'd1,
    SLOT_CLEAR = 2'd2,
    SLOT_READ  = 2'd3
  } slot_e;

  // Each byte adds its own carry, an AND of the bytes below it, because a
  // plain add is built as one ripple chain behind the forward select.
  function automatic logic [HIGH_W-1:0] increment(logic [HIGH_W-1:0] value);
    logic [HIGH_W-1:0] low_mask;
    for (int unsigned index = 0; index < HIGH_W / 8; index++) begin
      low_mask = (HIGH_W'(1) << (index * 8)) - 1'b1;
      increment[index*8+:8] = value[index*8+:8] + 8'((value & low_mask) == low_mask);
    end
  endfunction

  // INPUT REGISTERS
  // Events and host operations are registered alike, which keeps their order
  // and takes the APB decode off the counter select.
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

  // LOW BYTES AND CARRIES
  // The next carry to write is picked a cycle ahead and registered, which
  // keeps the priority encoder off the RAM read address. A pick whose carry
  // a clear has dropped in the meantime is not used.
  logic [ LOW_W-1:0] low                                       [NUM_CH];
  logic [NUM_CH-1:0] carry;  // a carry into the RAM word waits
  logic [NUM_CH-1:0] carry_left;
  logic [ IDX_W-1:0] pick_next;
  logic              pick_next_valid;
  logic [ IDX_W-1:0] carry_ch;
  logic              carry_pick;
  logic              carry_slot;
  logic              op_clears;

  assign op_clears  = in_op_valid && in_op_clear;
  assign carry_slot = !in_op_valid && carry_pick && carry[carry_ch];

  always_comb begin
    carry_left = carry;
    if (carry_slot) begin
      carry_left[carry_ch] = 1'b0;
    end
    pick_next       = '0;
    pick_next_valid = 1'b0;
    for (int ch = NUM_CH - 1; ch >= 0; ch--) begin
      if (carry_left[ch]) begin
        pick_next       = IDX_W'(ch);
        pick_next_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_pick <= 1'b0;
    end else begin
      carry_pick <= pick_next_valid;
    end
    carry_ch <= pick_next;
  end

  logic [LOW_W-1:0] event_low;
  logic             event_wraps;

  assign event_low   = low[in_event_ch];
  assign event_wraps = in_event_valid && (event_low == '1);

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_low
    logic event_here;
    logic clear_here;

    assign event_here = in_event_valid && (in_event_ch == IDX_W'(ch));
    assign clear_here = op_clears && (in_op_ch == IDX_W'(ch));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        low[ch]   <= '0;
        carry[ch] <= 1'b0;
      end else if (clear_here) begin
        low[ch]   <= LOW_W'(event_here);
        carry[ch] <= 1'b0;
      end else begin
        if (event_here) begin
          low[ch] <= event_low + 1'b1;
        end
        if (event_here && event_wraps) begin
          carry[ch] <= 1'b1;
        end else if (carry_slot && carry_ch == IDX_W'(ch)) begin
          carry[ch] <= 1'b0;
        end
      end
    end
  end

  // A carry that finds the previous one of its channel still waiting would be
  // lost. The wait is bounded far below 256 events, so this only flags a fault.
  logic carry_lost;

  assign carry_lost = event_wraps && carry[in_event_ch] &&
                      !(carry_slot && carry_ch == in_event_ch) && !(op_clears && in_op_ch == in_event_ch);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow <= 1'b0;
    end else begin
      overflow <= carry_lost;
    end
  end

  // SLOT
  // A host operation takes the RAM slot first. Its snapshot of the low byte
  // and the waiting carry is taken in the slot cycle, before the events of
  // the access cycle are counted.
  slot_e             slot;
  logic  [IDX_W-1:0] slot_ch;
  logic  [LOW_W-1:0] snap_low;
  logic              snap_carry;

  always_comb begin
    slot    = SLOT_NONE;
    slot_ch = carry_ch;
    if (in_op_valid) begin
      slot    = in_op_clear ? SLOT_CLEAR : SLOT_READ;
      slot_ch = in_op_ch;
    end else if (carry_slot) begin
      slot = SLOT_CARRY;
    end
  end

  always_ff @(posedge clk) begin
    snap_low   <= low[in_op_ch];
    snap_carry <= carry[in_op_ch];
  end

  // READ, MODIFY, WRITE
  // The forward hit and the written bit are looked up in the slot cycle and
  // registered, so that only a short select and the increment sit in front
  // of the RAM write.
  slot_e              e1_slot;
  logic  [ IDX_W-1:0] e1_ch;
  logic               e1_forward;  // the previous update wrote this channel
  logic               e1_written;
  logic  [HIGH_W-1:0] ram_rdata;
  logic               wr_en;
  logic  [HIGH_W-1:0] wr_data;
  logic  [HIGH_W-1:0] fwd_data;
  logic  [NUM_CH-1:0] written;  // words written since reset; others read as zero
  logic  [HIGH_W-1:0] value;
  logic  [HIGH_W-1:0] value_next;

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

  assign value_next = increment(value);
  assign wr_en      = (e1_slot == SLOT_CARRY) || (e1_slot == SLOT_CLEAR);
  assign wr_data    = (e1_slot == SLOT_CARRY) ? value_next : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (wr_en) begin
      written[e1_ch] <= 1'b1;
    end
    fwd_data <= wr_data;
    if (e1_slot == SLOT_READ) begin
      op_rdata <= {snap_carry ? value_next : value, snap_low};
    end
  end

  rdm_ram_2p #(
      .DEPTH          (NUM_CH),
      .WIDTH          (HIGH_W),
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

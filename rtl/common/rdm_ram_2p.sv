// Two-port RAM with one write port and one synchronous read port.
module rdm_ram_2p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit OUT_REG = 1'b0,  // one more cycle of read latency
    parameter bit ALLOW_COLLISION = 1'b0,  // caller discards reads of the word being written
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

  // MACRO TABLE
  localparam int unsigned MACRO_FLOP_BITS = 4096;
  localparam int unsigned MACRO_COUNT = 10;

  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0, 1:    return 64;
      2, 3, 4: return 256;
      5, 6, 7: return 512;
      default: return 1024;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0:       return 22;
      2, 5:    return 8;
      3, 6, 8: return 16;
      default: return 32;
    endcase
  endfunction

  // Area in square microns from the macro datasheets
  function automatic longint unsigned macro_area(int unsigned index);
    case (index)
      0:       return 39383;
      1:       return 52621;
      2:       return 38148;
      3:       return 57521;
      4:       return 96267;
      5:       return 57397;
      6:       return 88482;
      7:       return 150650;
      8:       return 155154;
      default: return 264167;
    endcase
  endfunction

  function automatic int unsigned macro_tiles(int unsigned index);
    return ((DEPTH + macro_depth(index) - 1) / macro_depth(index)) *
        ((WIDTH + macro_width(index) - 1) / macro_width(index));
  endfunction

  // Smallest total area wins, and the first entry wins a tie.
  function automatic int unsigned best_macro();
    int unsigned best = 0;
    for (int unsigned index = 1; index < MACRO_COUNT; index++) begin
      if (macro_tiles(index) * macro_area(index) < macro_tiles(best) * macro_area(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

  // READ DATA
  logic [WIDTH-1:0] read_data;

  if (DEPTH * WIDTH <= MACRO_FLOP_BITS) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // A read of the word being written returns unknown data, as the macro does.
    always_ff @(posedge clk) begin
      if (rd_en) begin
        read_data <= (wr_en && wr_addr == rd_addr) ? 'x : mem[rd_addr];
      end
    end

  end else begin : g_macro
    localparam int unsigned MACRO = best_macro();
    localparam int unsigned TILE_DEPTH = macro_depth(MACRO);
    localparam int unsigned TILE_WIDTH = macro_width(MACRO);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] wr_addr_full;
    logic [FULL_ADDR_W-1:0] rd_addr_full;
    logic [      ROW_W-1:0] wr_row;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] rd_row_q;
    logic [  PAD_WIDTH-1:0] wr_data_pad;
    logic [  PAD_WIDTH-1:0] rd_data_pad  [1 << ROW_W];

    assign wr_addr_full = FULL_ADDR_W'(wr_addr);
    assign rd_addr_full = FULL_ADDR_W'(rd_addr);
    assign wr_row       = (ROWS > 1) ? wr_addr_full[FULL_ADDR_W-1-:ROW_W] : '0;
    assign rd_row       = (ROWS > 1) ? rd_addr_full[FULL_ADDR_W-1-:ROW_W] : '0;
    assign wr_data_pad  = PAD_WIDTH'(wr_data);

    // Rows past the depth are tied off so that the read mux never indexes past the array.
    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_spare_row
      assign rd_data_pad[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        rdm_ram_2p_macro #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk    (clk),
            .wr_en  (wr_en && wr_row == ROW_W'(row)),
            .wr_addr(wr_addr_full[TILE_ADDR_W-1:0]),
            .wr_data(wr_data_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_en  (rd_en && rd_row == ROW_W'(row)),
            .rd_addr(rd_addr_full[TILE_ADDR_W-1:0]),
            .rd_data(rd_data_pad[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_row_q <= rd_row;
      end
    end

    assign read_data = rd_data_pad[rd_row_q][WIDTH-1:0];
  end

  // OUTPUT REGISTER
  if (OUT_REG) begin : g_out_reg
    logic read_q;

    always_ff @(posedge clk) begin
      read_q <= rd_en;
      if (read_q) begin
        rd_data <= read_data;
      end
    end
  end else begin : g_out_direct
    assign rd_data = read_data;
  end

endmodule

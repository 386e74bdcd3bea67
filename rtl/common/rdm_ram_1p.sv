// One-port RAM with a per-bit write mask and synchronous read.
module rdm_ram_1p #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit OUT_REG = 1'b0,  // one more cycle of read latency
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ WIDTH-1:0] wmask,
    output logic [ WIDTH-1:0] rdata
);

  // MACRO TABLE
  localparam int unsigned MACRO_FLOP_BITS = 4096;
  localparam int unsigned MACRO_COUNT = 17;

  function automatic int unsigned macro_depth(int unsigned index);
    case (index)
      0:              return 64;
      1, 2, 3, 4, 5:  return 256;
      6, 7, 8, 9:     return 512;
      10, 11, 12, 13: return 1024;
      14:             return 2048;
      default:        return 4096;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      1, 6, 10, 15: return 8;
      2, 7, 11, 16: return 16;
      3, 8, 12:     return 32;
      4:            return 48;
      default:      return 64;
    endcase
  endfunction

  // Area in square microns from the macro datasheets
  function automatic longint unsigned macro_area(int unsigned index);
    case (index)
      0:       return 50489;
      1:       return 17547;
      2:       return 28127;
      3:       return 49489;
      4:       return 70850;
      5:       return 93181;
      6:       return 26138;
      7:       return 45309;
      8:       return 79720;
      9:       return 150102;
      10:      return 49419;
      11:      return 79674;
      12:      return 140183;
      13:      return 263946;
      14:      return 491634;
      15:      return 146413;
      default: return 257609;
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
  logic             read;

  assign read = en && !we;

  if (DEPTH * WIDTH <= MACRO_FLOP_BITS) begin : g_flop
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= (mem[addr] & ~wmask) | (wdata & wmask);
      end
      if (read) begin
        read_data <= mem[addr];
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

    logic [FULL_ADDR_W-1:0] addr_full;
    logic [      ROW_W-1:0] row_sel;
    logic [      ROW_W-1:0] row_sel_q;
    logic [  PAD_WIDTH-1:0] wdata_pad;
    logic [  PAD_WIDTH-1:0] wmask_pad;
    logic [  PAD_WIDTH-1:0] rdata_pad [1 << ROW_W];

    assign addr_full = FULL_ADDR_W'(addr);
    assign row_sel   = (ROWS > 1) ? addr_full[FULL_ADDR_W-1-:ROW_W] : '0;
    assign wdata_pad = PAD_WIDTH'(wdata);
    assign wmask_pad = PAD_WIDTH'(wmask);

    // Rows past the depth are tied off so that the read mux never indexes past the array.
    for (genvar row = ROWS; row < (1 << ROW_W); row++) begin : g_spare_row
      assign rdata_pad[row] = '0;
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        rdm_ram_1p_macro #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .clk  (clk),
            .en   (en && row_sel == ROW_W'(row)),
            .we   (we),
            .addr (addr_full[TILE_ADDR_W-1:0]),
            .wdata(wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .wmask(wmask_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rdata(rdata_pad[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (read) begin
        row_sel_q <= row_sel;
      end
    end

    assign read_data = rdata_pad[row_sel_q][WIDTH-1:0];
  end

  // OUTPUT REGISTER
  if (OUT_REG) begin : g_out_reg
    logic read_q;

    always_ff @(posedge clk) begin
      read_q <= read;
      if (read_q) begin
        rdata <= read_data;
      end
    end
  end else begin : g_out_direct
    assign rdata = read_data;
  end

endmodule

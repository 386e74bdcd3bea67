// Frame store: two banks a carrier, written by the collector and served to SIC on one port.
module rdm_ra_fbuf #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic                 clk,
    input logic                 rst_n,
          rdm_ra_wr_if.fbuf     wr,
          rdm_ra_fs_sel_if.fbuf sel,
          rdm_ra_fs_if.store    det,
          rdm_ra_fs_if.store    dem,
          rdm_ra_fs_if.store    can
);

  import rdm_ra_pkg::*;

  localparam int unsigned BANKS = 2 * NUM_CAR;
  localparam int unsigned BANK_IDX_W = $clog2(BANKS);

  typedef enum logic [1:0] {
    USER_DET  = 2'd0,
    USER_DEM  = 2'd1,
    USER_CAN  = 2'd2,
    USER_NONE = 2'd3
  } user_e;

  // SIC PORT
  logic                         sic_rd_en;
  logic signed [FS_SADDR_W-1:0] sic_rd_addr;
  logic                         sic_wr_en;
  logic        [ FS_ADDR_W-1:0] sic_wr_addr;
  logic        [ FS_WORD_W-1:0] sic_wr_data;

  always_comb begin
    sic_rd_en   = 1'b0;
    sic_rd_addr = '0;
    sic_wr_en   = 1'b0;
    sic_wr_addr = '0;
    sic_wr_data = '0;
    case (user_e'(sel.user))
      USER_DET: begin
        sic_rd_en   = det.rd_en;
        sic_rd_addr = det.rd_addr;
      end
      USER_DEM: begin
        sic_rd_en   = dem.rd_en;
        sic_rd_addr = dem.rd_addr;
      end
      USER_CAN: begin
        sic_rd_en   = can.rd_en;
        sic_rd_addr = can.rd_addr;
        sic_wr_en   = can.wr_en;
        sic_wr_addr = can.wr_addr;
        sic_wr_data = can.wr_data;
      end
      default: ;
    endcase
  end

  // Addresses outside the frame are never sent to the RAM, so their data can be forced to zero.
  logic                  in_frame;
  logic [BANK_IDX_W-1:0] sic_bank;
  logic [BANK_IDX_W-1:0] wr_bank;

  assign in_frame = !sic_rd_addr[FS_SADDR_W-1] &&
      (FS_ADDR_W + 1)'(sic_rd_addr[FS_SADDR_W-2:0]) < sel.length;
  assign sic_bank = BANK_IDX_W'({sel.car, sel.bank});
  assign wr_bank = BANK_IDX_W'({wr.car, wr.bank});

  // BANKS
  logic [FS_WORD_W-1:0] bank_data[BANKS];

  // Each bank gets its own copy of the read address, held at zero while another bank is
  // selected. A shared address net would drive the pins of all 64 macros, which synthesis leaves
  // unbuffered and far too slow.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic                 sic_here;
    logic                 collect_write;
    logic                 sic_write;
    logic                 ram_wr_en;
    logic [FS_ADDR_W-1:0] ram_wr_addr;
    logic [FS_WORD_W-1:0] ram_wr_data;
    logic                 ram_rd_en;
    logic [FS_ADDR_W-1:0] ram_rd_addr;

    assign sic_here      = 32'(sic_bank) == bank;
    assign collect_write = wr.valid && 32'(wr_bank) == bank;
    assign sic_write     = sic_wr_en && sic_here;
    assign ram_wr_en     = collect_write || sic_write;
    assign ram_wr_addr   = collect_write ? wr.addr : sic_wr_addr;
    assign ram_wr_data   = collect_write ? wr.data : sic_wr_data;
    assign ram_rd_en     = sic_rd_en && in_frame && sic_here;
    assign ram_rd_addr   = sic_here ? sic_rd_addr[FS_ADDR_W-1:0] : '0;

    rdm_ram_2p #(
        .DEPTH(FS_DEPTH),
        .WIDTH(FS_WORD_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (ram_wr_en),
        .wr_addr(ram_wr_addr),
        .wr_data(ram_wr_data),
        .rd_en  (ram_rd_en),
        .rd_addr(ram_rd_addr),
        .rd_data(bank_data[bank])
    );
  end

  // READ DATA
  logic                  read_valid;
  logic                  read_in_frame;
  logic [BANK_IDX_W-1:0] read_bank;
  logic [ FS_WORD_W-1:0] rd_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid    <= 1'b0;
      read_in_frame <= 1'b0;
      read_bank     <= '0;
      rd_data       <= '0;
    end else begin
      read_valid    <= sic_rd_en;
      read_in_frame <= sic_rd_en && in_frame;
      if (sic_rd_en) begin
        read_bank <= sic_bank;
      end
      if (read_valid) begin
        rd_data <= read_in_frame ? bank_data[read_bank] : '0;
      end
    end
  end

  assign det.rd_data = rd_data;
  assign dem.rd_data = rd_data;
  assign can.rd_data = rd_data;

endmodule

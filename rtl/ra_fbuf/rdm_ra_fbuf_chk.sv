// Assertions bound to the frame store, with a word-level reference of every bank.
module rdm_ra_fbuf_chk #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     wr_valid,
    input logic        [     rdm_ra_pkg::CAR_W-1:0] wr_car,
    input logic                                     wr_bank,
    input logic        [ rdm_ra_pkg::FS_ADDR_W-1:0] wr_addr,
    input logic        [ rdm_ra_pkg::FS_WORD_W-1:0] wr_data,
    input logic        [     rdm_ra_pkg::CAR_W-1:0] sel_car,
    input logic                                     sel_bank,
    input logic        [   rdm_ra_pkg::FS_ADDR_W:0] sel_length,
    input logic        [                       1:0] sel_user,
    input logic                                     det_rd_en,
    input logic signed [rdm_ra_pkg::FS_SADDR_W-1:0] det_rd_addr,
    input logic                                     det_wr_en,
    input logic                                     dem_rd_en,
    input logic signed [rdm_ra_pkg::FS_SADDR_W-1:0] dem_rd_addr,
    input logic                                     dem_wr_en,
    input logic                                     can_rd_en,
    input logic signed [rdm_ra_pkg::FS_SADDR_W-1:0] can_rd_addr,
    input logic                                     can_wr_en,
    input logic        [ rdm_ra_pkg::FS_ADDR_W-1:0] can_wr_addr,
    input logic        [ rdm_ra_pkg::FS_WORD_W-1:0] can_wr_data,
    input logic        [ rdm_ra_pkg::FS_WORD_W-1:0] rd_data
);

  import rdm_ra_pkg::*;

  localparam int unsigned BANKS = 2 * NUM_CAR;
  localparam int unsigned LENGTH_MIN = NS_MIN * LS_MIN * RA_SPS;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SERVED PORT
  logic                         read;
  logic signed [FS_SADDR_W-1:0] read_addr;
  logic                         write;
  int unsigned                  sic_bank;
  int unsigned                  collect_bank;
  logic                         read_inside;

  always_comb begin
    read      = 1'b0;
    read_addr = '0;
    case (sel_user)
      2'd0: begin
        read      = det_rd_en;
        read_addr = det_rd_addr;
      end
      2'd1: begin
        read      = dem_rd_en;
        read_addr = dem_rd_addr;
      end
      2'd2: begin
        read      = can_rd_en;
        read_addr = can_rd_addr;
      end
      default: ;
    endcase
  end

  assign write        = (sel_user == 2'd2) && can_wr_en;
  assign sic_bank     = 2 * 32'(sel_car) + 32'(sel_bank);
  assign collect_bank = 2 * 32'(wr_car) + 32'(wr_bank);
  assign read_inside  = read_addr >= 0 && 32'(read_addr) < 32'(sel_length);

  // USERS
  a_det_idle :
  assert property (sel_user != 2'd0 |-> !det_rd_en && !det_wr_en)
  else $error("rdm_ra_fbuf: detector uses the SIC port while user %0d owns it", sel_user);

  a_dem_idle :
  assert property (sel_user != 2'd1 |-> !dem_rd_en && !dem_wr_en)
  else $error("rdm_ra_fbuf: demodulator uses the SIC port while user %0d owns it", sel_user);

  a_can_idle :
  assert property (sel_user != 2'd2 |-> !can_rd_en && !can_wr_en)
  else $error("rdm_ra_fbuf: canceller uses the SIC port while user %0d owns it", sel_user);

  a_readers_only :
  assert property (!det_wr_en && !dem_wr_en)
  else $error("rdm_ra_fbuf: a write from the detector or demodulator");

  // SELECTION
  a_sel_known :
  assert property (read || write |-> !$isunknown({sel_car, sel_bank, sel_length}))
  else $error("rdm_ra_fbuf: unknown bank selection");

  a_sel_carrier :
  assert property (read || write |-> 32'(sel_car) < NUM_CAR)
  else $error("rdm_ra_fbuf: SIC port on carrier %0d of a %0d-carrier build", sel_car, NUM_CAR);

  a_sel_length :
  assert property (read || write |-> 32'(sel_length) >= LENGTH_MIN && 32'(sel_length) <= FS_DEPTH)
  else $error("rdm_ra_fbuf: frame length %0d", sel_length);

  a_write_inside :
  assert property (write |-> 32'(can_wr_addr) < 32'(sel_length))
  else $error("rdm_ra_fbuf: SIC write to %0d outside the frame", can_wr_addr);

  a_collect_carrier :
  assert property (wr_valid |-> 32'(wr_car) < NUM_CAR)
  else $error("rdm_ra_fbuf: collector write to carrier %0d", wr_car);

  // BANKS NEVER MEET
  a_apart_write :
  assert property (wr_valid && write |-> collect_bank != sic_bank)
  else $error("rdm_ra_fbuf: collector and SIC write bank %0d together", sic_bank);

  a_apart_read :
  assert property (wr_valid && read |-> collect_bank != sic_bank)
  else $error("rdm_ra_fbuf: SIC reads bank %0d while the collector writes it", sic_bank);

  a_no_read_of_write :
  assert property (read && write && read_inside |-> 32'(read_addr) != 32'(can_wr_addr))
  else $error("rdm_ra_fbuf: SIC reads and writes address %0d in one cycle", can_wr_addr);

  // REFERENCE
  // Every word written is kept here, and each read is checked FS_RD_LAT cycles later against
  // the word as it stood in the read's cycle, or zero outside the frame.
  logic [FS_WORD_W-1:0] shadow       [BANKS*FS_DEPTH];
  logic                 shadow_set   [BANKS*FS_DEPTH];
  logic [FS_WORD_W-1:0] expect_data  [     FS_RD_LAT];
  logic [FS_RD_LAT-1:0] expect_valid;
  logic                 read_written;

  assign read_written = !read_inside || (sic_bank < BANKS &&
      shadow_set[sic_bank*FS_DEPTH+32'(read_addr)]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned word = 0; word < BANKS * FS_DEPTH; word++) begin
        shadow_set[word] <= 1'b0;
      end
    end else begin
      if (wr_valid && collect_bank < BANKS) begin
        shadow[collect_bank*FS_DEPTH+32'(wr_addr)]     <= wr_data;
        shadow_set[collect_bank*FS_DEPTH+32'(wr_addr)] <= 1'b1;
      end
      if (write && sic_bank < BANKS) begin
        shadow[sic_bank*FS_DEPTH+32'(can_wr_addr)]     <= can_wr_data;
        shadow_set[sic_bank*FS_DEPTH+32'(can_wr_addr)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[FS_RD_LAT-2:0], read};
    end
    expect_data[0] <= (read_inside && sic_bank < BANKS) ?
        shadow[sic_bank*FS_DEPTH+32'(read_addr)] : '0;
    for (int unsigned stage = 1; stage < FS_RD_LAT; stage++) begin
      expect_data[stage] <= expect_data[stage-1];
    end
  end

  a_read_written :
  assert property (read |-> read_written)
  else $error("rdm_ra_fbuf: SIC reads address %0d of bank %0d, never written", read_addr, sic_bank);

  a_read_data :
  assert property (expect_valid[FS_RD_LAT-1] |-> rd_data == expect_data[FS_RD_LAT-1])
  else $error("rdm_ra_fbuf: read data %h, expected %h", rd_data, expect_data[FS_RD_LAT-1]);

endmodule

// Shadow sets of the carriers, kept in flops field by field.
module rdm_ra_ctrl_shadow #(
    parameter  int unsigned NUM_CAR = 4,
    localparam int unsigned IDX_W   = (NUM_CAR > 1) ? $clog2(NUM_CAR) : 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            wr_en,
    input  logic                [IDX_W-1:0] wr_car,
    input  logic                [      2:0] wr_word,
    input  logic                [     31:0] wr_data,
    input  logic                [IDX_W-1:0] rd_car,
    input  logic                [      2:0] rd_word,
    output logic                [     31:0] rd_data,
    output rdm_ra_pkg::ra_cfg_t             shadow [NUM_CAR]
);

  import rdm_pkg::*;
  import rdm_ra_pkg::*;
  import rdm_ra_ctrl_pkg::*;

  // WORD LAYOUTS
  // verilator lint_off UNUSEDSIGNAL
  rsh_ctrl_t      ctrl_word;  // reserved bits are not stored
  rsh_frame_t     frame_word;
  ra_reg_offset_t offset_word;
  rsh_burst_t     burst_word;
  rsh_sync_cfg_t  sync_cfg_word;
  // verilator lint_on UNUSEDSIGNAL

  assign ctrl_word     = wr_data;
  assign frame_word    = wr_data;
  assign offset_word   = wr_data;
  assign burst_word    = wr_data;
  assign sync_cfg_word = wr_data;

  // STORE
  for (genvar car = 0; car < NUM_CAR; car++) begin : g_car
    logic write_here;

    assign write_here = wr_en && (wr_car == IDX_W'(car));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow[car] <= '0;
      end else if (write_here) begin
        case (wr_word)
          3'(RSH_CTRL): begin
            shadow[car].enable <= ctrl_word.enable;
            shadow[car].rate   <= ctrl_word.rate;
            shadow[car].bank   <= ctrl_word.bank;
            shadow[car].quota  <= ctrl_word.quota;
          end
          3'(RSH_FREQ):    shadow[car].freq <= wr_data;
          3'(RSH_FRAME): begin
            shadow[car].num_slots <= frame_word.num_slots;
            shadow[car].slot_len  <= frame_word.slot_len;
            shadow[car].guard     <= frame_word.guard;
            shadow[car].i_max     <= frame_word.i_max;
          end
          3'(RSH_OFFSET):  shadow[car].offset <= offset_word.offset;
          3'(RSH_BURST): begin
            shadow[car].rows     <= burst_word.rows;
            shadow[car].cols     <= burst_word.cols;
            shadow[car].replicas <= burst_word.replicas;
            shadow[car].seg      <= burst_word.seg;
          end
          3'(RSH_SYNC_CFG): begin
            shadow[car].sync_len <= sync_cfg_word.sync_len;
            shadow[car].det_thr  <= sync_cfg_word.det_thr;
            shadow[car].shift    <= sync_cfg_word.shift;
          end
          3'(RSH_SYNC_LO): shadow[car].sync[31:0] <= wr_data;
          default:         shadow[car].sync[63:32] <= wr_data;
        endcase
      end
    end
  end

  // READ BACK
  ra_cfg_t        read_set;
  rsh_ctrl_t      ctrl_read;
  rsh_frame_t     frame_read;
  ra_reg_offset_t offset_read;
  rsh_burst_t     burst_read;
  rsh_sync_cfg_t  sync_cfg_read;

  always_comb begin
    read_set = '0;
    for (int car = 0; car < NUM_CAR; car++) begin
      if (rd_car == IDX_W'(car)) begin
        read_set = shadow[car];
      end
    end
  end

  always_comb begin
    ctrl_read              = '0;
    ctrl_read.enable       = read_set.enable;
    ctrl_read.rate         = read_set.rate;
    ctrl_read.bank         = read_set.bank;
    ctrl_read.quota        = read_set.quota;
    frame_read             = '0;
    frame_read.num_slots   = read_set.num_slots;
    frame_read.slot_len    = read_set.slot_len;
    frame_read.guard       = read_set.guard;
    frame_read.i_max       = read_set.i_max;
    offset_read            = '0;
    offset_read.offset     = read_set.offset;
    burst_read             = '0;
    burst_read.rows        = read_set.rows;
    burst_read.cols        = read_set.cols;
    burst_read.replicas    = read_set.replicas;
    burst_read.seg         = read_set.seg;
    sync_cfg_read          = '0;
    sync_cfg_read.sync_len = read_set.sync_len;
    sync_cfg_read.det_thr  = read_set.det_thr;
    sync_cfg_read.shift    = read_set.shift;
    case (rd_word)
      3'(RSH_CTRL):     rd_data = ctrl_read;
      3'(RSH_FREQ):     rd_data = read_set.freq;
      3'(RSH_FRAME):    rd_data = frame_read;
      3'(RSH_OFFSET):   rd_data = offset_read;
      3'(RSH_BURST):    rd_data = burst_read;
      3'(RSH_SYNC_CFG): rd_data = sync_cfg_read;
      3'(RSH_SYNC_LO):  rd_data = read_set.sync[31:0];
      default:          rd_data = read_set.sync[63:32];
    endcase
  end

endmodule

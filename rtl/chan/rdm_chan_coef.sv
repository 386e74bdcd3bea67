// Coefficient RAM shared by the FIR reads and host accesses in FIR idle cycles.
module rdm_chan_coef
  import rdm_pkg::*;
#(
    localparam int unsigned BEAT_W = $clog2(FIR_TAPS / FIR_LANES),
    localparam int unsigned ADDR_W = BANK_W + BEAT_W
) (
    input logic clk,
    input logic rst_n,

    // FIR read, data two cycles later
    input  logic                        fir_read,
    input  logic [          ADDR_W-1:0] fir_addr,
    output logic [FIR_LANES*COEF_W-1:0] fir_data,

    // host
    input  logic                        host_req,
    input  logic                        host_write,
    input  logic        [   BANK_W-1:0] host_bank,
    input  logic        [FIR_TAP_W-1:0] host_tap,
    input  logic signed [   COEF_W-1:0] host_wdata,
    output logic                        host_ack,
    output logic signed [   COEF_W-1:0] host_rdata,

    output logic host_access  // the host holds the RAM this cycle
);

  localparam int unsigned WORD_W = FIR_LANES * COEF_W;
  localparam int unsigned DEPTH = NUM_BANKS * FIR_TAPS / FIR_LANES;
  localparam int unsigned LANE_W = $clog2(FIR_LANES);

  // HOST SEQUENCE
  logic host_busy;  // from the access until its ack
  logic ack_q;
  logic read_q1;
  logic read_q2;
  logic [LANE_W-1:0] host_lane;

  // A request seen in the cycle after an ack belongs to the finished access.
  assign host_access = host_req && !host_busy && !ack_q && !fir_read;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_busy <= 1'b0;
      ack_q     <= 1'b0;
      read_q1   <= 1'b0;
      read_q2   <= 1'b0;
      host_ack  <= 1'b0;
    end else begin
      read_q1  <= host_access && !host_write;
      read_q2  <= read_q1;
      host_ack <= (host_access && host_write) || read_q2;
      ack_q    <= host_ack;
      if (host_access) begin
        host_busy <= 1'b1;
      end else if (host_ack) begin
        host_busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_access) begin
      host_lane <= host_tap[LANE_W-1:0];
    end
  end

  // RAM PORT
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [WORD_W-1:0] wdata;
  logic [WORD_W-1:0] wmask;
  logic [WORD_W-1:0] rdata;

  assign en    = fir_read || host_access;
  assign we    = !fir_read && host_write;
  assign addr  = fir_read ? fir_addr : {host_bank, host_tap[FIR_TAP_W-1:LANE_W]};
  assign wdata = {FIR_LANES{host_wdata}};

  always_comb begin
    wmask = '0;
    wmask[host_tap[LANE_W-1:0]*COEF_W+:COEF_W] = '1;
  end

  rdm_ram_1p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WORD_W),
      .OUT_REG(1'b1)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .wmask(wmask),
      .rdata(rdata)
  );

  assign fir_data = rdata;

  always_ff @(posedge clk) begin
    if (read_q2) begin
      host_rdata <= rdata[host_lane*COEF_W+:COEF_W];
    end
  end

endmodule

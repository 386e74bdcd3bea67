// The framer's state store with its output register, read at the framer's spacing.
module rdm_m27_formal #(
    parameter  int unsigned NUM_CH = 48,
    localparam int unsigned WIDTH  = $bits(rdm_frm_pkg::state_t),
    localparam int unsigned ADDR_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1
) (
    input logic              clk,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  logic [WIDTH-1:0] rd_data;

  rdm_ram_2p #(
      .DEPTH  (NUM_CH),
      .WIDTH  (WIDTH),
      .OUT_REG(1'b1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // READ HISTORY
  logic read_before = 1'b0;  // a read in an earlier cycle
  logic read_two_ago = 1'b0;  // a read two or more cycles ago
  logic read_last = 1'b0;  // a read in the previous cycle

  always_ff @(posedge clk) begin
    read_before  <= read_before || rd_en;
    read_two_ago <= read_before;
    read_last    <= rd_en;
  end

  // Without its output register the wrapper drives read_data to the port, so the mutant's read
  // data is read_data and the original's is rd_data.
  always_comb begin
    if (read_two_ago && !read_last) begin
      assert (rd_data == u_ram.read_data);
    end
  end

endmodule

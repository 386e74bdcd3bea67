// Random masked traffic on one one-port RAM, checked against a reference array.
module tb_ram_1p_case #(
    parameter int unsigned DEPTH   = 48,
    parameter int unsigned WIDTH   = 64,
    parameter bit          OUT_REG = 1'b0,
    parameter int unsigned CYCLES  = 20000
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        done,
    output int unsigned errors,
    output int unsigned checks
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned LATENCY = OUT_REG ? 2 : 1;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int unsigned chunk = 0; chunk < (WIDTH + 31) / 32; chunk++) begin
      word[chunk*32+:32] = $urandom;
    end
    return word[WIDTH-1:0];
  endfunction

  // DUT
  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic [ WIDTH-1:0] rdata;

  rdm_ram_1p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .OUT_REG(OUT_REG)
  ) u_dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .wmask(wmask),
      .rdata(rdata)
  );

  // STIMULUS
  int unsigned cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      en    <= 1'b0;
      we    <= 1'b0;
      addr  <= '0;
      wdata <= '0;
      wmask <= '0;
    end else begin
      cycle <= cycle + 1;
      wdata <= random_word();

      // Fill every word in order first, then random traffic with idle stretches.
      if (cycle < DEPTH) begin
        en    <= 1'b1;
        we    <= 1'b1;
        addr  <= ADDR_W'(cycle);
        wmask <= '1;
      end else if (cycle < CYCLES && (cycle / 500) % 4 != 3) begin
        en    <= $urandom_range(3, 0) != 0;
        we    <= $urandom_range(1, 0) == 1;
        addr  <= ADDR_W'($urandom_range(DEPTH - 1, 0));
        wmask <= ($urandom_range(3, 0) == 0) ? '1 : random_word();
      end else begin
        en    <= 1'b0;
        we    <= $urandom_range(1, 0) == 1;
        addr  <= ADDR_W'($urandom_range(DEPTH - 1, 0));
        wmask <= random_word();
      end
    end
  end

  // REFERENCE
  logic [WIDTH-1:0] ref_mem    [  DEPTH];
  logic [DEPTH-1:0] written;
  logic             pipe_read  [LATENCY];
  logic             pipe_known [LATENCY];
  logic [WIDTH-1:0] pipe_data  [LATENCY];
  logic             hold_known;
  logic [WIDTH-1:0] hold_data;
  logic             cmp_known;
  logic [WIDTH-1:0] cmp_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        pipe_read[stage]  <= 1'b0;
        pipe_known[stage] <= 1'b0;
        pipe_data[stage]  <= '0;
      end
    end else begin
      if (en && we) begin
        ref_mem[addr] <= (ref_mem[addr] & ~wmask) | (wdata & wmask);
        if (wmask == '1) begin
          written[addr] <= 1'b1;
        end
      end
      pipe_read[0]  <= en && !we;
      pipe_known[0] <= en && !we && written[addr];
      pipe_data[0]  <= ref_mem[addr];
      for (int stage = 1; stage < LATENCY; stage++) begin
        pipe_read[stage]  <= pipe_read[stage-1];
        pipe_known[stage] <= pipe_known[stage-1];
        pipe_data[stage]  <= pipe_data[stage-1];
      end
    end
  end

  // Read data must hold through writes and idle cycles until the next read.
  always_comb begin
    cmp_known = hold_known;
    cmp_data  = hold_data;
    if (pipe_read[LATENCY-1]) begin
      cmp_known = pipe_known[LATENCY-1];
      cmp_data  = pipe_data[LATENCY-1];
    end
  end

  // CHECK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_known <= 1'b0;
      hold_data  <= '0;
      errors     <= 0;
      checks     <= 0;
      done       <= 1'b0;
    end else begin
      hold_known <= cmp_known;
      hold_data  <= cmp_data;
      if (cmp_known) begin
        checks <= checks + 1;
        if (rdata !== cmp_data) begin
          errors <= errors + 1;
          $error("ram_1p %0dx%0d: cycle %0d read %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                 cmp_data);
        end
      end
      done <= cycle > CYCLES + LATENCY + 1;
    end
  end

endmodule

// Random traffic on one two-port RAM, checked against a reference array.
module tb_ram_2p_case #(
    parameter int unsigned DEPTH           = 48,
    parameter int unsigned WIDTH           = 20,
    parameter bit          OUT_REG         = 1'b0,
    parameter bit          ALLOW_COLLISION = 1'b0,
    parameter int unsigned CYCLES          = 20000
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

  function automatic logic [ADDR_W-1:0] random_addr(int unsigned limit);
    return ADDR_W'($urandom_range(limit - 1, 0));
  endfunction

  // DUT
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;

  rdm_ram_2p #(
      .DEPTH          (DEPTH),
      .WIDTH          (WIDTH),
      .OUT_REG        (OUT_REG),
      .ALLOW_COLLISION(ALLOW_COLLISION)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // STIMULUS
  int unsigned cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle   <= 0;
      wr_en   <= 1'b0;
      rd_en   <= 1'b0;
      wr_addr <= '0;
      rd_addr <= '0;
      wr_data <= '0;
    end else begin
      logic [ADDR_W-1:0] next_wr_addr;
      logic [ADDR_W-1:0] next_rd_addr;
      logic              next_wr_en;
      logic              next_rd_en;

      cycle <= cycle + 1;

      // Fill every word in order first, then random traffic with idle stretches.
      if (cycle < DEPTH) begin
        next_wr_en   = 1'b1;
        next_wr_addr = ADDR_W'(cycle);
        next_rd_en   = cycle > 0 && $urandom_range(1, 0) == 1;
        next_rd_addr = random_addr((cycle > 0) ? cycle : 1);
      end else if (cycle < CYCLES && (cycle / 500) % 4 != 3) begin
        next_wr_en   = $urandom_range(1, 0) == 1;
        next_wr_addr = random_addr(DEPTH);
        next_rd_en   = $urandom_range(2, 0) != 0;
        next_rd_addr = random_addr(DEPTH);
        if (ALLOW_COLLISION && $urandom_range(7, 0) == 0) begin
          next_rd_addr = next_wr_addr;
        end
      end else begin
        next_wr_en   = cycle < CYCLES && $urandom_range(15, 0) == 0;
        next_wr_addr = random_addr(DEPTH);
        next_rd_en   = 1'b0;
        next_rd_addr = random_addr(DEPTH);
      end

      if (!ALLOW_COLLISION && next_wr_en && next_rd_en && next_rd_addr == next_wr_addr) begin
        next_rd_addr = (32'(next_wr_addr) + 1 < DEPTH) ? next_wr_addr + 1'b1 : '0;
      end

      wr_en   <= next_wr_en;
      wr_addr <= next_wr_addr;
      wr_data <= random_word();
      rd_en   <= next_rd_en;
      rd_addr <= next_rd_addr;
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

  // A read returns the word from before this cycle's write, and a collision is unknown.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      for (int stage = 0; stage < LATENCY; stage++) begin
        pipe_read[stage]  <= 1'b0;
        pipe_known[stage] <= 1'b0;
        pipe_data[stage]  <= '0;
      end
    end else begin
      if (wr_en) begin
        ref_mem[wr_addr] <= wr_data;
        written[wr_addr] <= 1'b1;
      end
      pipe_read[0]  <= rd_en;
      pipe_known[0] <= rd_en && written[rd_addr] && !(wr_en && wr_addr == rd_addr);
      pipe_data[0]  <= ref_mem[rd_addr];
      for (int stage = 1; stage < LATENCY; stage++) begin
        pipe_read[stage]  <= pipe_read[stage-1];
        pipe_known[stage] <= pipe_known[stage-1];
        pipe_data[stage]  <= pipe_data[stage-1];
      end
    end
  end

  // Read data must hold until the next read.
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
        if (rd_data !== cmp_data) begin
          errors <= errors + 1;
          $error("ram_2p %0dx%0d: cycle %0d read %h, expected %h", DEPTH, WIDTH, cycle, rd_data,
                 cmp_data);
        end
      end
      done <= cycle > CYCLES + LATENCY + 1;
    end
  end

endmodule

// Two-port RAM wrapper test at flop and macro sizes.
module tb_ram_2p;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  // CASES
  localparam int CASES = 5;

  logic        done  [CASES];
  int unsigned errors[CASES];
  int unsigned checks[CASES];

  tb_ram_2p_case #(
      .DEPTH(48),
      .WIDTH(20)
  ) u_case0 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_ram_2p_case #(
      .DEPTH  (100),
      .WIDTH  (40),
      .OUT_REG(1'b1)
  ) u_case1 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_ram_2p_case #(
      .DEPTH(1536),
      .WIDTH(32)
  ) u_case2 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  tb_ram_2p_case #(
      .DEPTH          (300),
      .WIDTH          (40),
      .OUT_REG        (1'b1),
      .ALLOW_COLLISION(1'b1)
  ) u_case3 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[3]),
      .errors(errors[3]),
      .checks(checks[3])
  );

  tb_ram_2p_case #(
      .DEPTH(48),
      .WIDTH(400)
  ) u_case4 (
      .clk   (clk),
      .rst_n (rst_n),
      .done  (done[4]),
      .errors(errors[4]),
      .checks(checks[4])
  );

  // Tiling expected from the datasheet areas, worked by hand
  function automatic int check_tiling(int index, int rows, int cols, int depth, int width,
                                      int exp_rows, int exp_cols, int exp_depth, int exp_width);
    $display("case %0d: %0d x %0d tiles of %0d x %0d", index, rows, cols, depth, width);
    if (rows != exp_rows || cols != exp_cols || depth != exp_depth || width != exp_width) begin
      $error("case %0d: expected %0d x %0d tiles of %0d x %0d", index, exp_rows, exp_cols,
             exp_depth, exp_width);
      return 1;
    end
    return 0;
  endfunction

  int failures = 0;

  initial begin
    #1 rst_n = 1'b0;

    failures += check_tiling(
        2,
        u_case2.u_dut.g_macro.ROWS,
        u_case2.u_dut.g_macro.COLS,
        u_case2.u_dut.g_macro.TILE_DEPTH,
        u_case2.u_dut.g_macro.TILE_WIDTH,
        3,
        1,
        512,
        32
    );
    failures += check_tiling(
        3,
        u_case3.u_dut.g_macro.ROWS,
        u_case3.u_dut.g_macro.COLS,
        u_case3.u_dut.g_macro.TILE_DEPTH,
        u_case3.u_dut.g_macro.TILE_WIDTH,
        1,
        3,
        512,
        16
    );
    failures += check_tiling(
        4,
        u_case4.u_dut.g_macro.ROWS,
        u_case4.u_dut.g_macro.COLS,
        u_case4.u_dut.g_macro.TILE_DEPTH,
        u_case4.u_dut.g_macro.TILE_WIDTH,
        1,
        13,
        64,
        32
    );

    repeat (4) @(posedge clk);
    rst_n = 1'b1;

    fork
      begin
        wait (done[0] && done[1] && done[2] && done[3] && done[4]);
      end
      begin
        repeat (100000) @(posedge clk);
        $error("watchdog: cases not done");
        failures++;
      end
    join_any
    disable fork;

    for (int index = 0; index < CASES; index++) begin
      $display("case %0d: %0d checks, %0d errors", index, checks[index], errors[index]);
      failures += errors[index];
      if (checks[index] < 1000) begin
        $error("case %0d: too few checks", index);
        failures++;
      end
    end

    if (failures != 0) begin
      $fatal(1, "TEST FAILED: %0d failures", failures);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

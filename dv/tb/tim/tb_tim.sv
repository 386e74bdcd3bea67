// Timing recovery testbench: both builds against the reference, and the phase detector alone.
module tb_tim;
  import tb_tim_pkg::*;

  localparam int BENCHES = 2;

  bit done       [BENCHES];
  int errors     [BENCHES];
  int stalls     [BENCHES];
  int tight      [BENCHES];
  int symbols    [BENCHES];
  int markers    [BENCHES];
  int flushes    [BENCHES];
  int vectors    [BENCHES];
  bit ped_done;
  int ped_errors;
  int ped_checks;

  tb_tim_bench #(
      .NUM_CH     (48),
      .SEED_OFFSET(0)
  ) u_large (
      .done           (done[0]),
      .errors         (errors[0]),
      .feedback_stalls(stalls[0]),
      .tight_feedback (tight[0]),
      .symbols_checked(symbols[0]),
      .markers_checked(markers[0]),
      .flush_markers  (flushes[0]),
      .vector_symbols (vectors[0])
  );

  tb_tim_bench #(
      .NUM_CH     (8),
      .SEED_OFFSET(100)
  ) u_small (
      .done           (done[1]),
      .errors         (errors[1]),
      .feedback_stalls(stalls[1]),
      .tight_feedback (tight[1]),
      .symbols_checked(symbols[1]),
      .markers_checked(markers[1]),
      .flush_markers  (flushes[1]),
      .vector_symbols (vectors[1])
  );

  tb_tim_ped_check u_ped_check (
      .done  (ped_done),
      .errors(ped_errors),
      .checks(ped_checks)
  );

  initial begin
    int failures;
    wait (done[0] && done[1] && ped_done);

    failures = ped_errors;
    for (int bench = 0; bench < BENCHES; bench++) begin
      $display(
          "bench %0d: %0d symbols, %0d markers (%0d flush), %0d feedback stall cycles, %0d symbols at the F limit",
          bench, symbols[bench], markers[bench], flushes[bench], stalls[bench], tight[bench]);
      failures += errors[bench];

      // Every feature must have been reached in both builds.
      if (symbols[bench] < 5000 || markers[bench] < 60 || flushes[bench] == 0) begin
        $error("bench %0d: too few symbols or markers checked", bench);
        failures++;
      end
      if (stalls[bench] == 0 || tight[bench] == 0) begin
        $error("bench %0d: the framer feedback never held a symbol", bench);
        failures++;
      end
    end
    $display("phase detector: %0d checks", ped_checks);

    // The model vectors are required whenever they are named.
    if ($test$plusargs("vectors=")) begin
      $display("model vectors: %0d symbols", vectors[0]);
      if (vectors[0] < 1000) begin
        $error("model vectors: too few symbols compared");
        failures++;
      end
    end else begin
      $display("model vectors: not run, no +vectors given");
    end
    $display("tracking symbols %0d, tracking steps %0d, N doubled %0d (%0d at N_MAX), halved %0d",
             tb_tim_ref::tracked, tb_tim_ref::stepped, tb_tim_ref::grown, tb_tim_ref::capped,
             tb_tim_ref::shrunk);
    $display("gated or zero votes %0d, wave restarts %0d", tb_tim_ref::quiet, tb_tim_ref::cleared);
    if (tb_tim_ref::tracked < 1000 || tb_tim_ref::stepped == 0 || tb_tim_ref::grown == 0 ||
        tb_tim_ref::capped == 0 || tb_tim_ref::shrunk == 0 || tb_tim_ref::quiet == 0 ||
        tb_tim_ref::cleared == 0) begin
      $error("a loop feature was never exercised");
      failures++;
    end

    if (failures != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", failures);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

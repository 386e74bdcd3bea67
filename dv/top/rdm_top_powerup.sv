// Power-up values of unreset state, forced at time 0 for the reset cases.
module rdm_top_powerup;

  import rdm_pkg::*;

  // PATH METRICS
  // With +powerup_metric two path metrics start within 1,024 of the 20-bit limits. The metric
  // pipeline valids start low so that the values stay until the first block loads its start
  // metrics, and the run stops if they did not last until reset ended.
  localparam int unsigned LOW_STATE = 15;
  localparam int unsigned HIGH_STATE = 7;
  localparam logic signed [PM_W-1:0] LOW_METRIC = -PM_W'(523372);
  localparam logic signed [PM_W-1:0] HIGH_METRIC = PM_W'(524000);

  initial begin
    if ($test$plusargs("powerup_metric")) begin
      force rdm_top.u_dec.u_acs.product_valid = 1'b0;
      force rdm_top.u_dec.u_acs.metric_valid = 1'b0;
      force rdm_top.u_dec.u_acs.path_metric[LOW_STATE] = LOW_METRIC;
      force rdm_top.u_dec.u_acs.path_metric[HIGH_STATE] = HIGH_METRIC;
      release rdm_top.u_dec.u_acs.product_valid;
      release rdm_top.u_dec.u_acs.metric_valid;
      release rdm_top.u_dec.u_acs.path_metric[LOW_STATE];
      release rdm_top.u_dec.u_acs.path_metric[HIGH_STATE];
      $display("rdm_top_powerup: path metrics %0d and %0d at power-up", LOW_METRIC, HIGH_METRIC);

      @(posedge rdm_top.rst_n);
      if (rdm_top.u_dec.u_acs.path_metric[LOW_STATE] != LOW_METRIC ||
          rdm_top.u_dec.u_acs.path_metric[HIGH_STATE] != HIGH_METRIC) begin
        $error("rdm_top_powerup: power-up metrics %0d and %0d not held until reset ends",
               rdm_top.u_dec.u_acs.path_metric[LOW_STATE],
               rdm_top.u_dec.u_acs.path_metric[HIGH_STATE]);
      end
    end
  end

endmodule

bind rdm_top rdm_top_powerup u_powerup ();

// Bank ownership between the frame collector and the SIC sequencer.
module rdm_ra_own_chk #(
    parameter int unsigned NUM_CAR = 4
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         wr_valid,
    input logic [rdm_ra_pkg::CAR_W-1:0] wr_car,
    input logic                         wr_bank,
    input logic [                  1:0] fcol_held[NUM_CAR],  // banks the collector gave away
    input logic [                  1:0] seq_held [NUM_CAR],  // banks the sequencer holds
    input logic                         drop_lost
);

  logic owner_bad;
  logic write_bad;

  always_comb begin
    owner_bad = 1'b0;
    write_bad = 1'b0;
    for (int c = 0; c < NUM_CAR; c++) begin
      if ((seq_held[c] & ~fcol_held[c]) != '0) owner_bad = 1'b1;
      if (wr_valid && 32'(wr_car) == c && seq_held[c][wr_bank]) write_bad = 1'b1;
    end
  end

`ifdef FORMAL
  // PROOF PROPERTIES
  owner_single :
  assert property (@(posedge clk) disable iff (!rst_n) !owner_bad);
  collect_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) !write_bad);
  drop_counted :
  assert property (@(posedge clk) disable iff (!rst_n) !drop_lost);
`else
  // SIMULATION PROPERTIES
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OWNERS
  owner_single :
  assert property (!owner_bad)
  else $error("rdm_ra_top: the sequencer holds a bank that the collector still owns");

  collect_write_free :
  assert property (!write_bad)
  else
    $error(
        "rdm_ra_top: carrier %0d bank %0d written while the sequencer holds it", wr_car, wr_bank
    );

  // DROP EVENTS
  drop_counted :
  assert property (!drop_lost)
  else $error("rdm_ra_top: a drop event of the collector was lost");
`endif

endmodule

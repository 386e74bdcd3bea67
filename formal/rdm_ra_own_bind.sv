// Binds the bank ownership checker into every rdm_ra_top instance.
bind rdm_ra_top rdm_ra_own_chk #(
    .NUM_CAR(NUM_CAR)
) u_own_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_valid (collect_wr.valid),
    .wr_car   (collect_wr.car),
    .wr_bank  (collect_wr.bank),
    .fcol_held(u_fcol.busy),
    .seq_held (u_seq.held),
    .drop_lost(u_fcol.drop_lost)
);

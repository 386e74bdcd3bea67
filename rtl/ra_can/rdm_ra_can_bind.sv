// Binds the canceller checker.
bind rdm_ra_can rdm_ra_can_chk u_rdm_ra_can_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cmd_valid     (cmd.valid),
    .cmd_ready     (cmd.ready),
    .cmd_twin_valid(cmd.twin_valid),
    .cmd_bits      (cmd.bits),
    .cmd_done      (cmd.done),
    .rd_en         (fs.rd_en),
    .rd_addr       (fs.rd_addr),
    .wr_en         (fs.wr_en),
    .wr_addr       (fs.wr_addr),
    .cancel_valid  (evt.cancel_valid),
    .sub_sat_valid (evt.sub_sat_valid),
    .frame_len     (frame_len),
    .regen_active  (state == CAN_REGEN)
);

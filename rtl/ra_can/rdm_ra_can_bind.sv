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

bind rdm_ra_can_mac rdm_ra_can_mac_chk u_rdm_ra_can_mac_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .issue     (issue),
    .job       (job),
    .index     (index),
    .a0        (a0),
    .b0        (b0),
    .a1        (a1),
    .b1        (b1),
    .busy      (busy),
    .err       (err),
    .power     (power),
    .slope_re  (slope_re),
    .slope_im  (slope_im),
    .gain_valid(gain_valid),
    .gain_imag (gain_imag),
    .gain_index(gain_index),
    .gain      (gain)
);

bind rdm_ra_can_step rdm_ra_can_step_chk #(
    .NUM_W(NUM_W),
    .DEN_W(DEN_W)
) u_rdm_ra_can_step_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .busy        (busy),
    .done        (done),
    .err         (err),
    .power       (power),
    .slope_re    (slope_re),
    .slope_im    (slope_im),
    .div_start   (div_start),
    .div_num     (div_num),
    .div_den     (div_den),
    .cordic_start(cordic_start),
    .cordic_x_in (cordic_x_in),
    .cordic_y_in (cordic_y_in),
    .cordic_z_in (cordic_z_in),
    .time_step   (time_step)
);

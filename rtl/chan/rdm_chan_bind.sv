// Binds the channelizer checker.
bind rdm_chan rdm_chan_chk #(
    .NUM_CH   (NUM_CH),
    .REUSE_GAP(REUSE_GAP),
    .QUEUE_W  (QUEUE_LEVEL_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .sample_valid (sched.sample_valid),
    .overrun      (sched.overrun),
    .inject_valid (sched.inject_valid),
    .inject_ch    (sched.inject_ch),
    .slot_valid   (slot_valid),
    .slot_ch      (slot_ch),
    .push         (push),
    .queue_full   (queue_full),
    .queue_valid  (queue_valid),
    .queue_pop    (queue_pop),
    .queue_level  (queue_level),
    .coef_req     (coef.req),
    .coef_ack     (coef.ack),
    .coef_read    (coef_read),
    .host_access  (host_access),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_hdr      (out_hdr),
    .out_i        (out_i),
    .out_q        (out_q),
    .overflow     (overflow.chan_flag)
);

// Binds the sweep checker into every rdm_chan instance.
bind rdm_chan rdm_chan_sweep_chk #(
    .NUM_CH(NUM_CH)
) u_sweep_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .sample_valid (sched.sample_valid),
    .overrun      (sched.overrun),
    .active_en    (sched.active_en),
    .inject_due   (sched.inject_due),
    .inject_flush (sched.inject_flush),
    .inject_valid (sched.inject_valid),
    .inject_ch    (sched.inject_ch),
    .slot_valid   (slot_valid),
    .slot_ch      (slot_ch),
    .slot_process (slot_process),
    .slot_inject  (slot_inject),
    .slot_flush   (slot_flush)
);

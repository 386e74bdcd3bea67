// Binds the control checker into every rdm_ctrl instance.
bind rdm_ctrl rdm_ctrl_chk #(
    .NUM_CH(NUM_CH)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .psel          (psel),
    .penable       (penable),
    .pready        (pready),
    .pslverr       (pslverr),
    .prdata        (prdata),
    .irq           (irq),
    .irq_status    (u_regs.irq_status),
    .irq_enable    (u_regs.irq_enable),
    .state         (state),
    .inject_due    (sched.inject_due),
    .park_req      (park.req),
    .inject_valid  (sched.inject_valid),
    .inject_ch     (sched.inject_ch),
    .retire_valid  (outc.retire_valid),
    .retire_ch     (outc.retire_ch),
    .close_valid   (outc.close_valid),
    .close_ch      (outc.close_ch),
    .close_cause   (outc.close_cause),
    .misorder      (misorder),
    .count_overflow(count_overflow),
    .coef_req      (coef.req),
    .coef_ack      (coef.ack)
);

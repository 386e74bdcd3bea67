// Binds the differential detector checker.
bind rdm_ddet rdm_ddet_chk u_rdm_ddet_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in.valid),
    .in_ready   (in.ready),
    .in_hdr     (in.hdr),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_hdr    (out.hdr),
    .out_soft_i (out.soft_i),
    .out_soft_q (out.soft_q),
    .out_present(out.present),
    .overflow   (overflow.ddet_flag)
);

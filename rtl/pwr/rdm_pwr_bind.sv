// Binds the power detector checker.
bind rdm_pwr rdm_pwr_chk u_rdm_pwr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .out_valid  (out.valid),
    .out_ready  (out.ready),
    .out_hdr    (out.hdr),
    .out_i      (out.i),
    .out_q      (out.q),
    .out_present(out.present),
    .shadow_req (shadow.req),
    .shadow_gnt (shadow.gnt),
    .shadow_ch  (shadow.ch),
    .shadow_word(shadow.word),
    .overflow   (overflow.pwr_flag)
);

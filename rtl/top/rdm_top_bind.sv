// Binds the top-level checker into rdm_top.
bind rdm_top rdm_top_chk #(
    .NUM_CH(NUM_CH)
) u_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr[15:2]),
    .pwdata       (pwdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq),
    .job_valid    (frm_dec.valid),
    .job_ready    (frm_dec.ready),
    .job_ch       (frm_dec.hdr.ch),
    .job_kind     (frm_dec.hdr.kind),
    .job          (frm_dec.job),
    .item_valid   (dec_out.valid),
    .item_ready   (dec_out.ready),
    .item_ch      (dec_out.hdr.ch),
    .item_kind    (dec_out.hdr.kind),
    .item         (dec_out.item)
);

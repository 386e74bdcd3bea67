// Binds the output checker into every rdm_out instance.
bind rdm_out rdm_out_chk #(
    .NUM_CH    (NUM_CH),
    .PAGE_CNT_W(PAGE_CNT_W),
    .PAGES     (PAGES)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in.valid),
    .in_ready     (in.ready),
    .in_hdr       (in.hdr),
    .in_item      (in.item),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tlast (m_axis_tlast),
    .overflow     (overflow.out_flag),
    .s1_valid     (s1_valid),
    .s1_is_data   (is_data),
    .s1_item      (s1_item),
    .st_open      (st_open),
    .st_drop      (st_drop),
    .release_valid(release_valid),
    .release_ready(release_ready),
    .release_held (held[release_ch]),
    .splice_valid (splice_valid),
    .splice_pages (ctx.pages),
    .s1_held      (held_ch),
    .held         (held),
    .free_pages   (free_pages),
    .burst_count  (burst_count)
);

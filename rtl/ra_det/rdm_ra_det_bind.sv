// Binds the detector checker.
bind rdm_ra_det rdm_ra_det_chk u_rdm_ra_det_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .visit_valid   (visit.valid),
    .visit_ready   (visit.ready),
    .visit_slot_len(visit.cfg.slot_len),
    .visit_sync_len(visit.cfg.sync_len),
    .visit_guard   (visit.cfg.guard),
    .visit_done    (visit.done),
    .visit_count   (visit.count),
    .visit_cand    (visit.cand),
    .fs_rd_en      (fs.rd_en),
    .fs_rd_addr    (fs.rd_addr),
    .fs_wr_en      (fs.wr_en),
    .ram_wr_en     (mf_wr_en),
    .ram_rd_en     (corr_issue),
    .pos_valid     (pos_valid),
    .pos_index     (pos_index)
);

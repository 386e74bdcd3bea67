// Binds the frame collector checker into every rdm_ra_fcol instance.
bind rdm_ra_fcol rdm_ra_fcol_chk #(
    .NUM_CAR(NUM_CAR)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in.valid),
    .in_ready       (in.ready),
    .in_hdr         (in.hdr),
    .cfg            (cfg.cfg),
    .collecting     (cfg.collecting),
    .wr_valid       (wr.valid),
    .wr_car         (wr.car),
    .wr_bank        (wr.bank),
    .wr_addr        (wr.addr),
    .done           (frame.done),
    .done_bank      (frame.done_bank),
    .done_number    (frame.done_number),
    .done_cfg       (frame.done_cfg),
    .release_bank   (frame.release_bank),
    .release_which  (frame.release_which),
    .drop_valid     (evt.drop_valid),
    .drop_car       (evt.drop_car),
    .drop_status    (evt.drop_status),
    .drop_number    (evt.drop_number),
    .store_sat_valid(evt.store_sat_valid),
    .store_sat_car  (evt.store_sat_car),
    .frame_start    (frame_start),
    .frame_number   (frame_number),
    .busy           (busy),
    .drop_lost      (drop_lost)
);

// Binds the frame store checker into every rdm_ra_fbuf instance.
bind rdm_ra_fbuf rdm_ra_fbuf_chk #(
    .NUM_CAR(NUM_CAR)
) u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .wr_valid   (wr.valid),
    .wr_car     (wr.car),
    .wr_bank    (wr.bank),
    .wr_addr    (wr.addr),
    .wr_data    (wr.data),
    .sel_car    (sel.car),
    .sel_bank   (sel.bank),
    .sel_length (sel.length),
    .sel_user   (sel.user),
    .det_rd_en  (det.rd_en),
    .det_rd_addr(det.rd_addr),
    .det_wr_en  (det.wr_en),
    .dem_rd_en  (dem.rd_en),
    .dem_rd_addr(dem.rd_addr),
    .dem_wr_en  (dem.wr_en),
    .can_rd_en  (can.rd_en),
    .can_rd_addr(can.rd_addr),
    .can_wr_en  (can.wr_en),
    .can_wr_addr(can.wr_addr),
    .can_wr_data(can.wr_data),
    .rd_data    (det.rd_data)
);

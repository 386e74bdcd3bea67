// Binds the RAM checkers into every wrapper instance.
bind rdm_ram_1p rdm_ram_1p_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);

bind rdm_ram_2p rdm_ram_2p_chk #(
    .DEPTH          (DEPTH),
    .ALLOW_COLLISION(ALLOW_COLLISION),
    .ADDR_W         (ADDR_W)
) u_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

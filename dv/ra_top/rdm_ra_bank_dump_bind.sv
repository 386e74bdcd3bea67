// Attaches the bank read-back to every two-port SRAM model.
bind rdm_sram_2p_model rdm_ra_bank_dump #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_bank_dump (.mem(mem));

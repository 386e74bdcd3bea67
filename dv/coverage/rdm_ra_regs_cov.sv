// Cover points of the register block: commands and writes that are refused or meet a state.
module rdm_ra_regs_cov (
    input logic clk,
    input logic rst_n,
    input logic command_car_bad,
    input logic command_bits_bad,
    input logic commit_pending,
    input logic commit_draining,
    input logic flush_pending,
    input logic flush_draining,
    input logic shadow_pending,
    input logic coef_locked
);

  // COMMANDS
  c_command_carrier_unmapped :
  cover property (@(posedge clk) disable iff (!rst_n) command_car_bad);
  c_command_bits :
  cover property (@(posedge clk) disable iff (!rst_n) command_bits_bad);
  c_commit_in_pending :
  cover property (@(posedge clk) disable iff (!rst_n) commit_pending);
  c_commit_in_draining :
  cover property (@(posedge clk) disable iff (!rst_n) commit_draining);
  c_flush_in_pending :
  cover property (@(posedge clk) disable iff (!rst_n) flush_pending);
  c_flush_in_draining :
  cover property (@(posedge clk) disable iff (!rst_n) flush_draining);

  // WRITES REFUSED BY STATE
  c_shadow_write_pending :
  cover property (@(posedge clk) disable iff (!rst_n) shadow_pending);
  c_coef_write_locked :
  cover property (@(posedge clk) disable iff (!rst_n) coef_locked);

endmodule

bind rdm_ra_ctrl_regs rdm_ra_regs_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .command_car_bad(access && is_command && pstrb == 4'hF && 32'(command.car) >= NUM_CAR),
    .command_bits_bad(access && is_command && pstrb == 4'hF && command.commit == command.flush),
    .commit_pending  (access && is_command && !refused && command.commit && !command.flush &&
                      32'(command.car) < NUM_CAR && sel_cmd_state == RAP_PENDING),
    .commit_draining (access && is_command && !refused && command.commit && !command.flush &&
                      32'(command.car) < NUM_CAR && sel_cmd_state == RAP_DRAINING),
    .flush_pending   (access && is_command && !refused && command.flush && !command.commit &&
                      32'(command.car) < NUM_CAR && sel_cmd_state == RAP_PENDING),
    .flush_draining  (access && is_command && !refused && command.flush && !command.commit &&
                      32'(command.car) < NUM_CAR && sel_cmd_state == RAP_DRAINING),
    .shadow_pending  (access && pwrite && pstrb == 4'hF && area == AREA_SHADOW &&
                      sel_state == RAP_PENDING),
    .coef_locked     (access && pwrite && pstrb == 4'hF && area == AREA_COEF &&
                      bank_locked[coef_addr.bank])
);

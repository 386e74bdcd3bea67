// Cover points of admission: each rule that refuses an enabled set, met alone.
module rdm_ra_admit_cov (
    input logic clk,
    input logic rst_n,
    input logic range_bad,     // a field outside its range
    input logic block_small,   // R·C under the minimum
    input logic no_fit,        // sync word, block and guards longer than a slot
    input logic quota_small,
    input logic pool_full,
    input logic bound_own,     // the set's own bound over its period
    input logic bound_active,  // the active set's bound over the new period
    input logic disabled       // a disabled set, always admitted
);

  // REFUSAL REASONS
  c_refuse_range :
  cover property (@(posedge clk) disable iff (!rst_n) range_bad);
  c_refuse_block_size :
  cover property (@(posedge clk) disable iff (!rst_n) block_small);
  c_refuse_slot_fit :
  cover property (@(posedge clk) disable iff (!rst_n) no_fit);
  c_refuse_quota :
  cover property (@(posedge clk) disable iff (!rst_n) quota_small);
  c_refuse_pool :
  cover property (@(posedge clk) disable iff (!rst_n) pool_full);
  c_refuse_own_bound :
  cover property (@(posedge clk) disable iff (!rst_n) bound_own);
  c_refuse_active_bound :
  cover property (@(posedge clk) disable iff (!rst_n) bound_active);
  c_admit_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) disabled);

endmodule

// Every reason but the range is taken with the range checks passed, and the last three with the
// earlier stages passed, so that each point is that rule alone.
bind rdm_ra_ctrl_admit rdm_ra_admit_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .range_bad(stage[1] && s1_enable && !s1_range_ok),
    .block_small(stage[1] && s1_enable && s1_range_ok && s1_rc < RC_W'(RC_MIN)),
    .no_fit      (stage[1] && s1_enable && s1_range_ok && FIT_W'(s1_fit_need) + FIT_W'(s1_rc) > FIT_W'(s1_ls)),
    .quota_small(stage[1] && s1_enable && s1_range_ok && s1_quota < min_pages),
    .pool_full(stage[3] && s3_enable && s3_ok && 32'(s3_pool) > POOL_PAGES),
    .bound_own(done && s4_enable && s4_ok && !own_ok),
    .bound_active(done && s4_enable && s4_ok && own_ok && !old_ok),
    .disabled(done && !s4_enable)
);

dv/coverage/rdm_cov_dump.sv
dv/coverage/rdm_ra_top_cov.sv
dv/coverage/rdm_ra_fcol_cov.sv
dv/coverage/rdm_ra_seq_cov.sv
dv/coverage/rdm_ra_acc_cov.sv
dv/coverage/rdm_ra_can_cov.sv
dv/coverage/rdm_ra_admit_cov.sv
dv/coverage/rdm_ra_regs_cov.sv

rtl/common/rdm_ra_tables_pkg.sv
rtl/common/rdm_ra_pkg.sv
rtl/common/rdm_ra_mark_if.sv
rtl/common/rdm_ra_cfg_if.sv
rtl/common/rdm_ra_wr_if.sv
rtl/common/rdm_ra_frame_if.sv
rtl/common/rdm_ra_fs_if.sv
rtl/common/rdm_ra_fs_sel_if.sv
rtl/common/rdm_ra_visit_if.sv
rtl/common/rdm_ra_dem_if.sv
rtl/common/rdm_ra_acc_if.sv
rtl/common/rdm_ra_can_if.sv
rtl/common/rdm_ra_seq_ctl_if.sv
rtl/common/rdm_ra_evt_if.sv

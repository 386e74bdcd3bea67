rtl/common/rdm_pkg.sv
rtl/common/rdm_burst_fb_if.sv
rtl/common/rdm_chan_pwr_if.sv
rtl/common/rdm_coef_if.sv
rtl/common/rdm_ddet_frm_if.sv
rtl/common/rdm_dec_out_if.sv
rtl/common/rdm_dil_rd_if.sv
rtl/common/rdm_frm_dec_if.sv
rtl/common/rdm_frm_evt_if.sv
rtl/common/rdm_overflow_if.sv
rtl/common/rdm_out_ctl_if.sv
rtl/common/rdm_park_if.sv
rtl/common/rdm_pwr_tim_if.sv
rtl/common/rdm_sched_if.sv
rtl/common/rdm_shadow_rd_if.sv
rtl/common/rdm_tim_ddet_if.sv
rtl/common/rdm_ram_1p_macro.sv
rtl/common/rdm_ram_2p_macro.sv
rtl/common/rdm_ram_1p.sv
rtl/common/rdm_ram_2p.sv

-f rtl/chan/rdm_chan.f
-f rtl/dec/rdm_dec.f
-f rtl/out/rdm_out.f
rtl/ddet/rdm_ddet_cordic.sv
rtl/ddet/rdm_ddet_limit.sv
-f rtl/ra_fcol/rdm_ra_fcol.f
-f rtl/ra_fbuf/rdm_ra_fbuf.f
-f rtl/ra_seq/rdm_ra_seq.f
-f rtl/ra_det/rdm_ra_det.f
-f rtl/ra_dem/rdm_ra_dem.f
-f rtl/ra_acc/rdm_ra_acc.f
-f rtl/ra_can/rdm_ra_can.f
-f rtl/ra_ctrl/rdm_ra_ctrl.f
rtl/ra_top/rdm_ra_top.sv

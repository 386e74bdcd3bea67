-f rtl/chan/rdm_chan.f
-f rtl/pwr/rdm_pwr.f
-f rtl/tim/rdm_tim.f
-f rtl/ddet/rdm_ddet.f
-f rtl/frm/rdm_frm.f
-f rtl/dec/rdm_dec.f
-f rtl/ctrl/rdm_ctrl.f
-f rtl/out/rdm_out.f
rtl/top/rdm_top.sv

-f rtl/common/rdm_common.f
-f rtl/common/rdm_common_chk.f
-f dv/macros/macros.f
-f rtl/chan/rdm_chan.f
-f rtl/chan/rdm_chan_chk.f
dv/tb/chan/tb_chan_ref_pkg.sv
dv/tb/chan/tb_chan.sv
dv/tb/chan_small/tb_chan_small.sv
-f formal/rdm_chan_sweep_chk.f

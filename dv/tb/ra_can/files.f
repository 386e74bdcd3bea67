-f rtl/common/rdm_common.f
-f rtl/common/rdm_ra_common.f
rtl/ddet/rdm_ddet_cordic.sv
rtl/chan/rdm_chan_cordic.sv
rtl/ra_dem/rdm_ra_front.sv
-f rtl/ra_can/rdm_ra_can.f
-f rtl/ra_can/rdm_ra_can_chk.f
-f rtl/ra_dem/rdm_ra_dem_chk.f
dv/tb/ra_can/tb_ra_can.sv

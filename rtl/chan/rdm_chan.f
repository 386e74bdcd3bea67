rtl/chan/rdm_chan_cordic.sv
rtl/chan/rdm_chan_sweep.sv
rtl/chan/rdm_chan_slot.sv
rtl/chan/rdm_chan_fifo.sv
rtl/chan/rdm_chan_coef.sv
rtl/chan/rdm_chan_fir.sv
rtl/chan/rdm_chan.sv

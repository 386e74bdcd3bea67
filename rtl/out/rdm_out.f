rtl/out/rdm_out_fifo.sv
rtl/out/rdm_out_free.sv
rtl/out/rdm_out_drain.sv
rtl/out/rdm_out.sv

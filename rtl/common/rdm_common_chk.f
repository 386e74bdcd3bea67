rtl/common/rdm_ram_1p_chk.sv
rtl/common/rdm_ram_2p_chk.sv
rtl/common/rdm_ram_bind.sv

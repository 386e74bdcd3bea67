[tasks]
large
small

[options]
mode prove

[engines]
abc pdr

[script]
large: read_slang rtl/common/rdm_pkg.sv rtl/frm/rdm_frm_pkg.sv rtl/common/rdm_ram_2p.sv m27/rdm_m27_formal.sv --top rdm_m27_formal -G NUM_CH=48
small: read_slang rtl/common/rdm_pkg.sv rtl/frm/rdm_frm_pkg.sv rtl/common/rdm_ram_2p.sv m27/rdm_m27_formal.sv --top rdm_m27_formal -G NUM_CH=8
prep -top rdm_m27_formal
flatten
memory_map -formal
formalff -clk2ff -ff2anyinit
rename -witness

[files]
rtl rtl
m27 dv/mutants/m27

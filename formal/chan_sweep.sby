[tasks]
sweep_members
sweep_order
sweep_bound
overrun_rule
marker_slot
cover

[options]
~cover: mode prove
cover: mode cover
cover: depth 20

[engines]
~cover: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -f rtl/common/rdm_common.f -f dv/macros/macros.f -f rtl/chan/rdm_chan.f -f formal/rdm_chan_sweep_chk.f formal/rdm_chan_formal.sv --top rdm_chan_formal
prep -top rdm_chan_formal
flatten
--pycode-begin--
if task != "cover":
    output("chformal -cover -remove")
    output(f"chformal -assert -remove c:*_chk.* c:*_chk.{task} %d")
--pycode-end--
# Memories become named flops here, because the conversion of a pdr counterexample into a
# trace fails on the unnamed flops that the later mapping would make.
memory_map -formal
formalff -clk2ff -ff2anyinit
rename -witness
rename -unescape
setattr -unset hdlname

[files]
rtl rtl
formal formal
dv/macros dv/macros

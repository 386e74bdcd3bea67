[tasks]
owner_single
collect_write_free
drop_counted
frame_once
handed_legal
sic_port_owned
step_budget
turn_length
own_steps
round_robin
sic_bound
cover

[options]
--pycode-begin--
INDUCTION = ("own_steps", "sic_bound")
if task == "cover":
    output("mode cover")
    output("depth 70")
    output("vcd_sim on")
else:
    output("mode prove")
    if task in INDUCTION:
        output("depth 8")
--pycode-end--

[engines]
--pycode-begin--
INDUCTION = ("own_steps", "sic_bound")
if task == "cover" or task in INDUCTION:
    output("smtbmc bitwuzla")
else:
    output("abc pdr")
--pycode-end--

[script]
--pycode-begin--
INDUCTION = ("own_steps", "sic_bound")
# Properties proved in their own tasks, assumed where the collector's hand-over is cut free
ASSUMED = {"own_steps": ("frame_once", "handed_legal"),
           "sic_bound": ("frame_once", "step_budget", "turn_length", "own_steps", "round_robin")}
files = ("-f rtl/common/rdm_common.f -f rtl/common/rdm_ra_common.f -f rtl/ra_fcol/rdm_ra_fcol.f "
         "-f rtl/ra_seq/rdm_ra_seq.f formal/rdm_ra_formal_pkg.sv formal/rdm_ra_sic_chk.sv "
         "formal/rdm_ra_sic_bind.sv formal/rdm_ra_own_chk.sv formal/rdm_ra_sic_formal.sv")
params = {"sic_bound": "-G HANDED_CUT=1",
          "drop_counted": "-G ITEM_GAP=6 -G FLUSH_GAP=2"}.get(task, "")
output(f"read_slang -D FORMAL {files} {params} --top rdm_ra_sic_formal")
output("prep -top rdm_ra_sic_formal")
output("flatten")
if task == "cover":
    output("chformal -assert -remove")
else:
    output("chformal -cover -remove")
    kept = (task,) + ASSUMED.get(task, ())
    keep = " ".join(f"c:*_chk.{name} %d" for name in kept)
    output(f"chformal -assert -remove c:*_chk.* {keep}")
    if task in ASSUMED:
        output("chformal -assert2assume " + " ".join(f"c:*_chk.{name}" for name in ASSUMED[task]))
        output("cutpoint w:frame.done w:frame.done_bank w:frame.done_cfg w:frame.done_number")
    # The helpers of own_steps are proved in its task and assumed for sic_bound.
    if task == "sic_bound":
        output("chformal -assert2assume c:helper_* c:*.helper_*")
    elif task != "own_steps":
        output("chformal -assert -remove c:helper_* c:*.helper_*")
    if task != "sic_bound":
        output("chformal -assert -remove c:*.bound_helper_*")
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

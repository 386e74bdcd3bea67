[tasks]
shadow_write_idle
loaded_set
one_marker
state_sequence
refused_no_change
due_after_flush
due_after_park
due_only_expected
late_report_flag
report_not_lost
retire_to_idle
marker_handoff
progress
cover
cover_late
cover_loaded

[options]
--pycode-begin--
INDUCTION = ("due_after_park", "due_only_expected", "late_report_flag", "one_marker", "loaded_set", "progress", "shadow_write_idle", "state_sequence", "report_not_lost", "due_after_flush")
# The injection timing, the marker count, the loaded set and progress close by k-induction with
# the helper invariants of the checker and the wrapper. The rest is proved by pdr.
if task.startswith("cover"):
    output("mode cover")
    output("depth 50")
    # The solver takes minutes to print a long trace signal by signal. The simulator writes it
    # from the witness instead.
    output("vcd_sim on")
else:
    output("mode prove")
    if task in INDUCTION:
        output("depth 8")
--pycode-end--

[engines]
--pycode-begin--
INDUCTION = ("due_after_park", "due_only_expected", "late_report_flag", "one_marker", "loaded_set", "progress", "shadow_write_idle", "state_sequence", "report_not_lost", "due_after_flush")
if task.startswith("cover") or task in INDUCTION:
    output("smtbmc bitwuzla")
else:
    output("abc pdr")
--pycode-end--

[script]
--pycode-begin--
INDUCTION = ("due_after_park", "due_only_expected", "late_report_flag", "one_marker", "loaded_set", "progress", "shadow_write_idle", "state_sequence", "report_not_lost", "due_after_flush")
output("read_slang -D FORMAL -f rtl/common/rdm_common.f -f rtl/ctrl/rdm_ctrl.f -f formal/rdm_ctrl_apply_chk.f formal/rdm_ctrl_formal.sv --top rdm_ctrl_formal")
output("prep -top rdm_ctrl_formal")
output("flatten")
output("cutpoint w:u_ctrl.regs.cand_ok")
if task == "cover":
    output("chformal -assert -remove")
    output("chformal -cover -remove c:*cover_loaded_read c:*cover_late_report")
elif task == "cover_late":
    output("chformal -assert -remove")
    output("chformal -cover -remove c:*_chk.cover_* c:*_chk.cover_late_report %d")
elif task == "cover_loaded":
    output("chformal -assert -remove")
    output("chformal -cover -remove c:*_chk.cover_* c:*_chk.cover_loaded_read %d")
else:
    output("chformal -cover -remove")
    if task in INDUCTION:
        keep = " ".join(f"c:*_chk.{name} %d" for name in (task, "refused_no_change", "state_sequence", "marker_handoff",
                                                                 "shadow_write_idle"))
        output(f"chformal -assert -remove c:*_chk.* {keep} c:*.helper_* %d")
    else:
        output(f"chformal -assert -remove c:*_chk.* c:*_chk.{task} %d")
        output("chformal -assert -remove c:helper_*")
if task not in ("cover_loaded", "loaded_set"):
    output("cutpoint w:u_ctrl.u_shadow.ram_rdata")
# Counters, stamp registers and the set checks reach no property. The cover tasks cut them too,
# so that they show reachability in the model that the proofs use.
output("cutpoint c:u_ctrl.g_count* c:u_ctrl.u_apply.u_restart* c:u_ctrl.u_apply.u_commit* c:u_ctrl.u_apply.u_park*")
output("cutpoint w:u_ctrl.u_regs.set_ok w:u_ctrl.u_regs.cand_quota w:u_ctrl.u_regs.cand_units")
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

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
cover
cover_loaded
no_race_shadow_write_idle
no_race_state_sequence
no_race_due_after_flush
no_race_report_not_lost
no_race_one_marker
no_race_due_after_park
no_race_due_only_expected
no_race_late_report_flag
no_race_loaded_set

[options]
--pycode-begin--
# In the reduced environment the injection timing closes by k-induction with the helpers of the
# checker. Everything else is proved by pdr.
prop = task[len("no_race_"):] if task.startswith("no_race_") else task
if prop.startswith("cover"):
    output("mode cover")
    output("depth 50")
else:
    output("mode prove")
    if task in ("no_race_due_after_park", "no_race_due_only_expected", "no_race_late_report_flag", "no_race_one_marker",
                "no_race_loaded_set"):
        output("depth 8")
--pycode-end--

[engines]
--pycode-begin--
if task in ("cover", "cover_loaded", "no_race_due_after_park", "no_race_due_only_expected", "no_race_late_report_flag",
            "no_race_one_marker", "no_race_loaded_set"):
    output("smtbmc bitwuzla")
else:
    output("abc pdr")
--pycode-end--

[script]
--pycode-begin--
# A task named no_race_PROPERTY runs in the reduced environment without park reports during FLUSH.
prop = task[len("no_race_"):] if task.startswith("no_race_") else task
reduced = "-D FORMAL_NO_FLUSH_RACE" if prop != task else ""
output(f"read_slang -D FORMAL {reduced} -f rtl/common/rdm_common.f -f rtl/ctrl/rdm_ctrl.f -f formal/rdm_ctrl_apply_chk.f formal/rdm_ctrl_formal.sv --top rdm_ctrl_formal")
output("prep -top rdm_ctrl_formal")
output("flatten")
output("cutpoint w:u_ctrl.cand_ok")
if prop == "cover":
    output("chformal -assert -remove")
    output("chformal -cover -remove c:*cover_loaded_read")
elif prop == "cover_loaded":
    output("chformal -assert -remove")
    output("chformal -cover -remove c:*_chk.cover_* c:*_chk.cover_loaded_read %d")
else:
    output("chformal -cover -remove")
    if prop != task and prop in ("due_after_park", "due_only_expected", "late_report_flag", "one_marker", "loaded_set"):
        keep = " ".join(f"c:*_chk.{name} %d" for name in (prop, "refused_no_change", "state_sequence", "marker_handoff",
                                                                 "shadow_write_idle"))
        output(f"chformal -assert -remove c:*_chk.* {keep} c:*.helper_* %d")
    else:
        output(f"chformal -assert -remove c:*_chk.* c:*_chk.{prop} %d")
        output("chformal -assert -remove c:helper_*")
if prop not in ("cover_loaded", "loaded_set"):
    output("cutpoint w:u_ctrl.u_shadow.ram_rdata")
# Counters, stamp registers and the set checks reach no property. The cover tasks cut them too,
# so that they show reachability in the model that the proofs use.
output("cutpoint c:u_ctrl.g_count* c:u_ctrl.u_apply.u_restart* c:u_ctrl.u_apply.u_commit* c:u_ctrl.u_apply.u_park*")
output("cutpoint w:u_ctrl.set_ok w:u_ctrl.cand_quota w:u_ctrl.cand_units")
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

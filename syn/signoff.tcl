# SIGN-OFF FIGURES
# One line per figure, read by syn/check_pnr.py. Slacks are with the extracted parasitics.
set report [open $::env(REPORTS_DIR)/signoff.rpt w]

set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "unrouted_nets $unrouted"
puts $report "wiring_faults [check_wiring]"

foreach corner $::env(CORNERS) {
  puts $report "setup_slack_$corner [format %.3f [worst_slack -max -corner $corner]]"
  puts $report "hold_slack_$corner [format %.3f [worst_slack -min -corner $corner]]"
}
close $report

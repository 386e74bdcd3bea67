# Synthesis and timing of one build. The Makefile passes everything through the environment.
set top      $::env(SYNTH_TOP)
set out      $::env(SYNTH_OUT)
set threads  [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 4}]

proc read_file_list {path} {
  set words {}
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} continue
    if {[string match "-f *" $line]} {
      lappend words {*}[read_file_list [string trim [string range $line 3 end]]]
    } else {
      lappend words $line
    }
  }
  close $handle
  return $words
}

set_thread_count $threads

# Registers keep their polarity so that the equivalence checker can pair them.
set_design_rules -same_polarity

# LIBRARIES
# The standard cells go first because the first Liberty file sets the units.
read_liberty -dont_use $::env(SYNTH_DONT_USE) $::env(SYNTH_STDCELL_LIB)
foreach lib $::env(SYNTH_MACRO_LIBS) {
  read_liberty $lib
}
read_lef -tech $::env(SYNTH_TECH_LEF)
read_lef -library $::env(SYNTH_STDCELL_LEF)
foreach lef $::env(SYNTH_MACRO_LEFS) {
  read_lef -library $lef
}

# DESIGN
set files {}
foreach source $::env(SYNTH_FILE_LISTS) {
  if {[file extension $source] eq ".f"} {
    lappend files {*}[read_file_list $source]
  } else {
    lappend files $source
  }
}
set params {}
foreach param $::env(SYNTH_PARAMS) {
  lappend params -parameter $param
}
# Sub-modules laid out on their own stay instances of black boxes.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach box $::env(SYNTH_BLACKBOXES) {
    lappend params -blackbox $box
  }
}
read_rtl -top $top {*}$params {*}$files
link_design $top
read_sdc $::env(SYNTH_SDC)

# The stages folder guides the equivalence checker from the RTL to this netlist.
synthesize -effort medium -stages $out/stages
write_netlist $out/$top.v

# The ports of the black boxes, for the step that turns them into ports of this netlist
if {[info exists ::env(SYNTH_BLACKBOXES)] && $::env(SYNTH_BLACKBOXES) ne ""} {
  write_reference $out/reference.v
}

# REPORTS
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_memories > $out/memories.rpt
report_worst_slack -max > $out/slack.rpt
report_worst_slack -min >> $out/slack.rpt
report_tns -max >> $out/slack.rpt
report_checks -path_delay max -group_path_count 10 > $out/paths_max.rpt
report_checks -path_delay max -group_path_count 5000 -format end -slack_max 0 > $out/failing_endpoints.rpt
report_checks -path_delay min -group_path_count 5 > $out/paths_min.rpt
report_check_types -max_slew -max_capacitance -violators > $out/drv.rpt

# gatesyn tools/synth.tcl TOP SDC OUT_DIR SOURCES..
# SYN_LIBS lists the Liberty files, macros included, and SYN_UNITS the instances
# whose worst paths are reported apart.

set sources [lassign $argv top sdc out_dir]
file mkdir $out_dir

# libraries, without the cells the platform bars
if {[info exists ::env(SYN_THREADS)]} {
  set_thread_count $::env(SYN_THREADS)
}
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$::env(SYN_LIBS)

# design
read_rtl -top $top $sources
link_design $top
read_sdc $sdc

# build
synthesize -stages $out_dir/stages
write_netlist -flat $out_dir/$top.v

# reports
set report $out_dir/$top.rpt
report_results > $report
report_cell_usage >> $report
report_memories >> $report
report_checks -path_count 200 -format end >> $report
report_checks -path_count 20 >> $report

# worst setup path into each unit
set unit_report $out_dir/$top.units.rpt
close [open $unit_report w]
if {[info exists ::env(SYN_UNITS)]} {
  foreach unit $::env(SYN_UNITS) {
    set ends [get_pins -quiet $unit.*/D]
    if {[llength $ends] == 0} {
      continue
    }
    set channel [open $unit_report a]
    puts $channel "\nunit $unit"
    close $channel
    report_checks -to $ends -path_count 1 >> $unit_report
  }
}

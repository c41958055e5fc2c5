source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

set failures {}

# recovery and removal count too, whatever the saved constraints hold
unset_path_exceptions -from [get_ports rst_ni]

# slack at each corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -$min_max -corner $corner]
    puts [format "signoff %s %s worst slack %.1f ps" $corner $check $slack]
    if {$slack < 0} {
      lappend failures "$corner $check slack $slack"
    }
  }
}

# reset pins alone, for the record
set reset_report $::env(REPORTS_DIR)/signoff_reset.json
foreach {check min_max} {recovery max removal min} {
  report_checks -from [get_ports rst_ni] -path_delay $min_max -format json > $reset_report
  set channel [open $reset_report]
  set found [regexp {"slack":\s*(-?[0-9.eE+-]+)} [read $channel] -> slack]
  close $channel
  if {!$found} {
    lappend failures "no $check path from rst_ni"
    continue
  }
  # the json report is in seconds
  set slack [expr {$slack * 1e12}]
  puts [format "signoff reset %s worst slack %.1f ps" $check $slack]
  if {$slack < 0} {
    lappend failures "reset $check slack $slack"
  }
}

# routing
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff unrouted nets $unrouted"
if {$unrouted > 0} {
  lappend failures "$unrouted unrouted nets"
}

# the router's own DRC report, which is empty when clean
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
  lappend failures "no DRC report"
} else {
  set channel [open $drc_file]
  set violations [regexp -all -line {^\s*violation type} [read $channel]]
  close $channel
  puts "signoff router DRC violations $violations"
  if {$violations > 0} {
    lappend failures "$violations DRC violations"
  }
}

if {[llength $failures] > 0} {
  puts "signoff FAIL: [join $failures {, }]"
  exit 1
}
puts "signoff PASS"

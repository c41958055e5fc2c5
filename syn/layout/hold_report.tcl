source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
unset_path_exceptions -from [get_ports rst_ni]

# hold buffers are the instances that repair names hold<n>
set block [ord::get_db_block]
set count 0
set is_hold {}
foreach inst [$block getInsts] {
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    dict set is_hold [$inst getName] 1
    incr count
  }
}
puts "hold buffers $count"

proc hold_output {inst} {
  foreach iterm [$inst getITerms] {
    if {[$iterm isOutputSignal]} {
      return $iterm
    }
  }
  return ""
}

# buffers in front of each endpoint, along the chain that feeds it
set depth {}
set start {}
foreach inst [$block getInsts] {
  set name [$inst getName]
  if {![dict exists $is_hold $name]} {
    continue
  }
  set input ""
  foreach iterm [$inst getITerms] {
    if {[$iterm isInputSignal]} {
      set input $iterm
    }
  }
  set net [$input getNet]
  set driver ""
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      set driver [[$iterm getInst] getName]
    }
  }
  if {$driver ne "" && [dict exists $is_hold $driver]} {
    continue
  }

  # walk forward from the first buffer of a chain, through every branch
  set frontier [list $inst 1]
  while {[llength $frontier] > 0} {
    set frontier [lassign $frontier current level]
    set out_net [[hold_output $current] getNet]
    foreach load [$out_net getITerms] {
      if {![$load isInputSignal]} {
        continue
      }
      set load_inst [$load getInst]
      if {[dict exists $is_hold [$load_inst getName]]} {
        lappend frontier $load_inst [expr {$level + 1}]
        continue
      }
      set pin "[$load_inst getName]/[[$load getMTerm] getName]"
      if {![dict exists $depth $pin] || [dict get $depth $pin] < $level} {
        dict set depth $pin $level
        dict set start $pin [expr {$driver eq "" ? "port" : $driver}]
      }
    }
    foreach bterm [$out_net getBTerms] {
      set pin "port [$bterm getName]"
      if {![dict exists $depth $pin] || [dict get $depth $pin] < $level} {
        dict set depth $pin $level
        dict set start $pin [expr {$driver eq "" ? "port" : $driver}]
      }
    }
  }
}

# what drives each chain: a port or its input buffer, a register or other logic
proc source_kind {name} {
  if {$name eq "port" || [string match input* $name]} {
    return port
  }
  set inst [[ord::get_db_block] findInst $name]
  if {$inst ne "NULL" && [[$inst getMaster] isSequential]} {
    return register
  }
  return logic
}

# loads by the number of buffers in front of them
set ranked [lsort -integer -decreasing -stride 2 -index 1 $depth]
puts "loads behind hold buffers [expr {[llength $ranked] / 2}]"
set histogram {}
set kinds {}
foreach {pin level} $ranked {
  dict incr histogram $level
  dict incr kinds [source_kind [dict get $start $pin]] $level
}
foreach level [lsort -integer [dict keys $histogram]] {
  puts "buffers in front $level loads [dict get $histogram $level]"
}
dict for {kind buffers} $kinds {
  puts "buffers on chains from $kind $buffers"
}
set shown 0
foreach {pin level} $ranked {
  set from [dict get $start $pin]
  puts "load $pin buffers $level from $from ([source_kind $from])"
  if {[incr shown] == 15} {
    break
  }
}

# the longest chains between registers at the fast corner, with the clock arrivals at both ends
set shown 0
foreach {pin level} $ranked {
  if {[string match "port *" $pin] || [source_kind [dict get $start $pin]] ne "register"} {
    continue
  }
  report_checks -path_delay min -corner BC -through [get_pins $pin] -format full_clock_expanded
  if {[incr shown] == 3} {
    break
  }
}

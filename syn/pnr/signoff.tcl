# Sign-off figures of a routed unit, one "name value" line each, read by
# syn/pnr/pnr_report.sh

set report [open $::env(REPORTS_DIR)/skh_signoff.rpt w]

# Slack at each corner, in ps
foreach corner $::env(CORNERS) {
  puts $report [format "setup_slack %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $report [format "hold_slack %s %.1f" $corner [worst_slack -min -corner $corner]]
}

# Recovery and removal at each corner, in ps. A unit without them has lost
# its reset timing, so the line is left out and the report script fails.
set async_pins [all_registers -async_pins]
puts $report "async_pins [llength $async_pins]"
foreach corner $::env(CORNERS) {
  foreach {check delay} {recovery max removal min} {
    if {[llength $async_pins] == 0} {
      break
    }
    set ends [find_timing_paths -to $async_pins -path_delay $delay -corner $corner \
      -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] == 0} {
      continue
    }
    set end [lindex $ends 0]
    if {[$end check_role] ne $check} {
      continue
    }
    puts $report [format "%s_slack %s %.1f" $check $corner [sta::time_sta_ui [$end slack]]]
  }
}

# Cells, counted without fillers, taps and other cells that carry no logic
set physical_only [find_physical_only_masters]
set cells 0
set area 0.0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] >= 0} {
    continue
  }
  if {[string match FILLER* [$master getName]] || [string match DECAP* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
}
puts $report "cells $cells"
puts $report [format "area %.2f" $area]

# Signal nets with two pins or more, and how many of them have wires
set nets 0
set routed 0
foreach net [$block getNets] {
  if {[lsearch -exact {SIGNAL CLOCK} [$net getSigType]] < 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] ne "NULL"} {
    incr routed
  }
}
puts $report "nets $nets"
puts $report "routed_nets $routed"

# Violations that the router left as markers
foreach category [$block getMarkerCategories] {
  if {[$category getName] eq "DRC"} {
    puts $report "drc_markers [$category getMarkerCount]"
  }
}

close $report

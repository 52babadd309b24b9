# Synthesis and pre-placement timing of one build
#   gatesyn tools/syn.tcl OUT TOP FILE_LIST PARAMETERS SDC_FILES LIBERTY_FILES DONT_USE MEMORY_BITS THREADS [STAGES]
# Lists are Tcl lists. The standard cells come first in LIBERTY_FILES, because
# the first file sets the time unit, and the macros last. STAGES, if given, is
# the folder of stages that eqcheck takes as hints.

lassign $argv out_dir top file_list parameters sdc_files liberty_files dont_use memory_bits threads stages_dir

set_thread_count $threads
set_memory_limit $memory_bits
read_liberty -dont_use $dont_use $liberty_files

# Registers keep their polarity where eqcheck is to prove the netlist
if {$stages_dir ne ""} {
  set_design_rules -same_polarity
}

# Cells are grouped into the modules after optimizing over their borders, so
# that the reports can be broken down by unit
set_keep_hierarchy -all -across

# File list, with include folders given as +incdir+
set read_options [list -top $top]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
set sources {}
set list_file [open $file_list]
foreach word [split [read $list_file]] {
  if {$word eq "" || [string match "#*" $word]} {
    continue
  } elseif {[regexp {^\+incdir\+(.+?)\+?$} $word -> folder]} {
    lappend read_options -include $folder
  } else {
    lappend sources $word
  }
}
close $list_file
read_rtl {*}$read_options {*}$sources

foreach sdc $sdc_files {
  read_sdc $sdc
}

if {$stages_dir ne ""} {
  synthesize -stages $stages_dir
} else {
  synthesize
}

# Reports at the period of the constraints
report_results > $out_dir/results.rpt
report_worst_slack -as_given > $out_dir/worst_slack.rpt
report_checks -path_count 10 -format end -as_given > $out_dir/worst_paths.rpt
report_checks -path_count 10 -as_given > $out_dir/worst_paths_full.rpt
report_checks -path_count 100000 -slack_max 0 -format end -as_given > $out_dir/failing.rpt
report_checks -from [all_inputs -no_clocks] -to [all_outputs] -path_count 100000 -format end -as_given > $out_dir/io_paths.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_estimate > $out_dir/estimate.rpt

# Paths that start at an input port, to an output port in full (io_paths.rpt
# lists them all) and to a register, so that a path through the block and
# deep logic behind an input stand out
set port_inputs [all_inputs -no_clocks]
report_checks -from $port_inputs -to [all_outputs] -path_count 20 -as_given > $out_dir/ports_through_full.rpt
report_checks -from $port_inputs -to [all_registers -data_pins] -path_count 100000 -format end -as_given > $out_dir/ports_in.rpt
report_checks -from $port_inputs -to [all_registers -data_pins] -path_count 20 -as_given > $out_dir/ports_in_full.rpt

# Cells, registers, area and setup slack by unit, the first level of the
# hierarchy below the top, in ps
proc unit_of {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}
set units [dict create]
proc add_to {unit key value} {
  upvar units units
  if {![dict exists $units $unit $key]} {
    dict set units $unit $key 0
  }
  dict set units $unit $key [expr {[dict get $units $unit $key] + $value}]
}
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  add_to $unit cells 1
  add_to $unit area [get_property $cell area]
}
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    add_to [unit_of [get_full_name $cell]] registers 1
  }
}
set endpoints [all_registers -data_pins]
foreach port [all_outputs] {
  lappend endpoints $port
}
foreach pin $endpoints {
  set slack [get_property $pin slack_max]
  if {$slack >= 1e29} {
    continue
  }
  if {[get_property $pin is_port]} {
    set unit ports
  } else {
    set name [get_full_name $pin]
    set unit [unit_of [string range $name 0 [expr {[string last / $name] - 1}]]]
  }
  add_to $unit endpoints 1
  if {$slack < 0} {
    add_to $unit failing 1
  }
  if {![dict exists $units $unit worst] || $slack < [dict get $units $unit worst]} {
    dict set units $unit worst $slack
  }
}
set unit_report [open $out_dir/units.rpt w]
foreach unit [lsort [dict keys $units]] {
  set line "unit $unit"
  foreach key {cells registers area endpoints failing} {
    set value 0
    if {[dict exists $units $unit $key]} {
      set value [dict get $units $unit $key]
    }
    if {$key eq "area"} {
      append line [format " area %.1f" $value]
    } else {
      append line [format " %s %d" $key $value]
    }
  }
  if {[dict exists $units $unit worst]} {
    append line [format " worst %.1f" [dict get $units $unit worst]]
  } else {
    append line " worst none"
  }
  puts $unit_report $line
}
close $unit_report

write_netlist -flat -paths $out_dir/$top.v

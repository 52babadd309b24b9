# Synthesis and pre-placement timing of one build
#   gatesyn tools/syn.tcl OUT TOP FILE_LIST PARAMETERS SDC_FILES LIBERTY_FILES DONT_USE MEMORY_BITS THREADS
# Lists are Tcl lists. The standard cells come first in LIBERTY_FILES, because
# the first file sets the time unit, and the macros last.

lassign $argv out_dir top file_list parameters sdc_files liberty_files dont_use memory_bits threads

set_thread_count $threads
set_memory_limit $memory_bits
read_liberty -dont_use $dont_use $liberty_files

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

synthesize

# Reports at the period of the constraints
report_results > $out_dir/results.rpt
report_worst_slack -as_given > $out_dir/worst_slack.rpt
report_checks -path_count 10 -format end -as_given > $out_dir/worst_paths.rpt
report_checks -path_count 10 -as_given > $out_dir/worst_paths_full.rpt
report_checks -path_count 100000 -slack_max 0 -format end -as_given > $out_dir/failing.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_estimate > $out_dir/estimate.rpt
write_netlist $out_dir/$top.v

#!/usr/bin/env bash
# Summary of the synthesis reports of tools/syn.tcl
#   tools/syn_report.sh DIR
# Fails on a missing report, a line it cannot read, units that do not add up
# to the totals, or negative setup slack.
set -euo pipefail

dir=$1
for report in results worst_slack worst_paths failing area units; do
  [ -s "$dir/$report.rpt" ] || {
    echo "synth report: $dir/$report.rpt is missing or empty"
    exit 1
  }
done

# Paths from an input port to an output port, in builds that report them
io_report=
[ -f "$dir/io_paths.rpt" ] && io_report=$dir/io_paths.rpt

awk -v dir="$dir" '
  function bad(file, text) {
    printf "synth report: cannot read %s: %s\n", file, text
    failed = 1
    exit 1
  }

  /^# generated-by: / { next }

  FILENAME ~ /results.rpt$/ {
    if ($0 ~ /^cells [0-9]+$/) cells = $2
    else if ($0 ~ /^registers [0-9]+$/) registers = $2
    else if ($0 ~ /^area [0-9.]+$/) area = $2
    else if ($0 ~ /^worst slack (-?[0-9.]+|none)$/) worst = $3
    else if ($0 ~ /^total negative slack -?[0-9.]+$/) total = $4
    else if ($0 ~ /^(cpu|peak memory) /) ;
    else if ($0 ~ /^slacks are by ideal clocks and wires by fan-out alone/) ;
    else bad(FILENAME, $0)
    next
  }

  FILENAME ~ /worst_slack.rpt$/ {
    if ($0 ~ /^worst slack -?[0-9.]+$/) worst_given = $3
    else bad(FILENAME, $0)
    next
  }

  FILENAME ~ /area.rpt$/ {
    if ($0 !~ /^area [0-9.]+$/) bad(FILENAME, $0)
    next
  }

  FILENAME ~ /io_paths.rpt$/ {
    io_seen = 1
    if ($0 == "" || $0 == "no path is found") next
    if (!match($0, /^Endpoint [^ ]+, slack -?[0-9.]+, from [^ ]+$/)) bad(FILENAME, $0)
    io_paths++
    next
  }

  FILENAME ~ /(worst_paths|failing).rpt$/ {
    if ($0 == "") next
    if ($0 == "no path is found" && FILENAME ~ /failing.rpt$/) next
    if (!match($0, /^Endpoint [^ ]+, slack -?[0-9.]+, from [^ ]+$/)) bad(FILENAME, $0)
    end_point = $2
    sub(/,$/, "", end_point)
    slack = $4 + 0
    start_point = $6
    if (FILENAME ~ /worst_paths.rpt$/) {
      paths++
      path_slack[paths] = slack
      path_start[paths] = start_point
      path_end[paths] = end_point
    } else if (slack < 0) {
      failing_count++
    }
    next
  }

  # One line a unit, the first level below the top, and one for the ports
  FILENAME ~ /units.rpt$/ {
    if ($0 !~ /^unit [^ ]+ cells [0-9]+ registers [0-9]+ area [0-9.]+ endpoints [0-9]+ failing [0-9]+ worst (-?[0-9.]+|none)$/) bad(FILENAME, $0)
    units++
    unit_name[units] = $2
    unit_cells[units] = $4
    unit_registers[units] = $6
    unit_area[units] = $8
    unit_endpoints[units] = $10
    unit_failing[units] = $12
    unit_worst[units] = $14
    failing_sum += $12
    cell_sum += $4
    register_sum += $6
    area_sum += $8
    next
  }

  END {
    if (failed) exit 1
    if (cells == "" || registers == "" || area == "" || worst_given == "" || paths == 0) {
      print "synth report: results incomplete"
      exit 1
    }
    printf "synth: worst setup slack %.1f ps, %d failing endpoints\n", worst_given, failing_sum
    printf "synth: %d cells, %d of them registers, area %.1f um2\n", cells, registers, area
    if (io_seen) printf "synth: %d output ports reached straight from an input port\n", io_paths
    print "synth: worst paths (slack in ps, start, end)"
    for (i = 1; i <= paths; i++) printf "  %9.1f  %s  ->  %s\n", path_slack[i], path_start[i], path_end[i]
    if (failing_count > failing_sum) {
      printf "synth report: failing.rpt lists %d failing endpoints, the units only %d\n", failing_count, failing_sum
      exit 1
    }
    if (cell_sum != cells || register_sum != registers || area_sum < area * 0.999 || area_sum > area * 1.001) {
      printf "synth report: units add up to %d cells, %d registers and %.1f um2, not the totals\n", cell_sum, register_sum, area_sum
      exit 1
    }
    print "synth: by unit (worst setup slack in ps, failing endpoints, cells, registers, area in um2)"
    for (i = 1; i <= units; i++) {
      printf "  %-20s %9s %7d %9d %8d %10.1f\n", unit_name[i], unit_worst[i], unit_failing[i], unit_cells[i], unit_registers[i], unit_area[i]
    }
    printf "  %-20s %9.1f %7d %9d %8d %10.1f\n", "total", worst_given, failing_sum, cells, registers, area
    exit worst_given < 0 ? 2 : 0
  }
' "$dir/results.rpt" "$dir/worst_slack.rpt" "$dir/area.rpt" "$dir/worst_paths.rpt" "$dir/failing.rpt" "$dir/units.rpt" $io_report || {
  status=$?
  [ "$status" -eq 2 ] && echo "synth: FAILED, setup slack is negative"
  exit 1
}

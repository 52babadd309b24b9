#!/usr/bin/env bash
# Summary of the synthesis reports of tools/syn.tcl
#   tools/syn_report.sh DIR
# Fails on a missing report, a line it cannot read, or negative setup slack.
set -euo pipefail

dir=$1
for report in results worst_slack worst_paths failing area; do
  [ -s "$dir/$report.rpt" ] || {
    echo "synth report: $dir/$report.rpt is missing or empty"
    exit 1
  }
done

awk -v dir="$dir" '
  function bad(file, text) {
    printf "synth report: cannot read %s: %s\n", file, text
    failed = 1
    exit 1
  }

  # Unit of an instance path: the first u_ level below the core and bank
  # generates, or top for ports and top-level flops
  function unit_of(name, parts, count, i) {
    count = split(name, parts, ".")
    for (i = 1; i < count; i++) {
      if (parts[i] ~ /^u_/) {
        sub(/^u_/, "", parts[i])
        sub(/\[.*$/, "", parts[i])
        return parts[i]
      }
    }
    return "top"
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
    } else {
      unit = unit_of(end_point)
      failing[unit]++
      if (!(unit in unit_worst) || slack < unit_worst[unit]) unit_worst[unit] = slack
      failing_count++
    }
    next
  }

  END {
    if (failed) exit 1
    if (cells == "" || registers == "" || area == "" || worst_given == "" || paths == 0) {
      print "synth report: results incomplete"
      exit 1
    }
    printf "synth: worst setup slack %.1f ps, %d failing endpoints\n", worst_given, failing_count
    printf "synth: %d cells, %d of them registers, area %.1f um2\n", cells, registers, area
    print "synth: worst paths (slack in ps, start, end)"
    for (i = 1; i <= paths; i++) printf "  %9.1f  %s  ->  %s\n", path_slack[i], path_start[i], path_end[i]
    if (failing_count > 0) {
      print "synth: failing endpoints by unit (count, worst slack in ps)"
      for (unit in failing) printf "  %-12s %7d %9.1f\n", unit, failing[unit], unit_worst[unit]
    }
    exit worst_given < 0 ? 2 : 0
  }
' "$dir/results.rpt" "$dir/worst_slack.rpt" "$dir/area.rpt" "$dir/worst_paths.rpt" "$dir/failing.rpt" || {
  status=$?
  [ "$status" -eq 2 ] && echo "synth: FAILED, setup slack is negative"
  exit 1
}

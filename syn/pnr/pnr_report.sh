#!/usr/bin/env bash
# Sign-off summary of one routed unit
#   syn/pnr/pnr_report.sh UNIT REPORTS_DIR
# Fails on a missing report, a line it cannot read, an unrouted net, a router
# DRC violation, or negative setup or hold slack at either corner.
set -euo pipefail

unit=$1
dir=$2
signoff=$dir/skh_signoff.rpt
drc=$dir/5_route_drc.rpt
for report in "$signoff" "$drc"; do
  [ -f "$report" ] || {
    echo "pnr $unit: $report is missing"
    exit 1
  }
done

awk -v unit="$unit" '
  function bad(file, text) {
    printf "pnr %s: cannot read %s: %s\n", unit, file, text
    failed = 1
    exit 1
  }

  # A line given twice is as unreadable as a garbled one
  FILENAME ~ /skh_signoff[.]rpt$/ {
    if ($0 ~ /^(setup|hold)_slack (WC|BC) -?[0-9]+([.][0-9]+)?$/ && !(($1 " " $2) in slack)) slack[$1 " " $2] = $3
    else if ($0 ~ /^(cells|nets|routed_nets|drc_markers) [0-9]+$/ && !($1 in figure)) figure[$1] = $2
    else if ($0 ~ /^area [0-9]+([.][0-9]+)?$/ && !($1 in figure)) figure[$1] = $2
    else bad(FILENAME, $0)
    next
  }

  # One block for each violation: its type, then its sources, box and layer
  FILENAME ~ /5_route_drc[.]rpt$/ {
    if ($0 ~ /^[ 	]*violation type: [^ ]/) violations++
    else if ($0 ~ /^[ 	]+(srcs|comment|congestion information|layer):/) ;
    else if ($0 ~ /^[ 	]+(bbox|layer) = [^ ]/) ;
    else if ($0 ~ /^[ \t]*$/) ;
    else bad(FILENAME, $0)
    next
  }

  END {
    if (failed) exit 1
    split("setup_slack WC,hold_slack WC,setup_slack BC,hold_slack BC", keys, ",")
    for (i = 1; i <= 4; i++) if (!(keys[i] in slack)) {
      printf "pnr %s: no %s in the sign-off report\n", unit, keys[i]
      exit 1
    }
    split("cells area nets routed_nets drc_markers", names, " ")
    for (i = 1; i <= 5; i++) if (!(names[i] in figure)) {
      printf "pnr %s: no %s in the sign-off report\n", unit, names[i]
      exit 1
    }
    if (figure["drc_markers"] != violations + 0) {
      printf "pnr %s: the DRC report lists %d violations and the layout holds %d markers\n", unit, violations, figure["drc_markers"]
      exit 1
    }
    unrouted = figure["nets"] - figure["routed_nets"]
    printf "pnr %s: %d cells, area %.1f um2\n", unit, figure["cells"], figure["area"]
    printf "pnr %s: %d of %d nets routed, %d DRC violations\n", unit, figure["routed_nets"], figure["nets"], violations
    printf "pnr %s: setup slack %.1f ps at WC, %.1f ps at BC\n", unit, slack["setup_slack WC"], slack["setup_slack BC"]
    printf "pnr %s: hold slack %.1f ps at WC, %.1f ps at BC\n", unit, slack["hold_slack WC"], slack["hold_slack BC"]
    fail = unrouted > 0 || violations > 0
    for (key in slack) if (slack[key] < 0) fail = 1
    if (fail) printf "pnr %s: FAILED\n", unit
    else printf "pnr %s: passed\n", unit
    exit fail
  }
' "$signoff" "$drc"

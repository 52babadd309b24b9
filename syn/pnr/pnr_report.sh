#!/usr/bin/env bash
# Sign-off summary of one routed unit
#   syn/pnr/pnr_report.sh UNIT REPORTS_DIR
# Fails on a missing report, a line it cannot read, an unrouted net, a router
# DRC violation, or negative setup, hold, recovery or removal slack at either
# corner. A unit with asynchronous pins fails if either of the last two is
# missing.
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
    if ($0 ~ /^(setup|hold|recovery|removal)_slack (WC|BC) -?[0-9]+([.][0-9]+)?$/ && !(($1 " " $2) in slack)) slack[$1 " " $2] = $3
    else if ($0 ~ /^(cells|nets|routed_nets|drc_markers|async_pins) [0-9]+$/ && !($1 in figure)) figure[$1] = $2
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
    split("cells area nets routed_nets drc_markers async_pins", names, " ")
    for (i = 1; i <= 6; i++) if (!(names[i] in figure)) {
      printf "pnr %s: no %s in the sign-off report\n", unit, names[i]
      exit 1
    }
    if (figure["async_pins"] > 0) {
      split("recovery_slack WC,removal_slack WC,recovery_slack BC,removal_slack BC", keys, ",")
      for (i = 1; i <= 4; i++) if (!(keys[i] in slack)) {
        printf "pnr %s: %d asynchronous pins and no %s in the sign-off report\n", unit, figure["async_pins"], keys[i]
        exit 1
      }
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
    if (figure["async_pins"] > 0) {
      printf "pnr %s: recovery slack %.1f ps at WC, %.1f ps at BC\n", unit, slack["recovery_slack WC"], slack["recovery_slack BC"]
      printf "pnr %s: removal slack %.1f ps at WC, %.1f ps at BC\n", unit, slack["removal_slack WC"], slack["removal_slack BC"]
    } else printf "pnr %s: no asynchronous pins\n", unit
    fail = unrouted > 0 || violations > 0
    for (key in slack) if (slack[key] < 0) fail = 1
    if (fail) printf "pnr %s: FAILED\n", unit
    else printf "pnr %s: passed\n", unit
    exit fail
  }
' "$signoff" "$drc"

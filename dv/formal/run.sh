#!/usr/bin/env bash
# Runs the proof tasks of the list and reports each one
#   dv/formal/run.sh          every listed task
#   dv/formal/run.sh NAME     the tasks of one proof
# A task passes only when SymbiYosys ends it with PASS. A failure, an
# undecided or timed-out proof, or a tool error fails the run, unless the
# task is in known_open.list with its reason.
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
list=${FORMAL_LIST:-$here/proofs.list}
open_list=${FORMAL_OPEN:-$here/known_open.list}
out=$(mkdir -p "${FORMAL_OUT:-build/formal}" && cd "${FORMAL_OUT:-build/formal}" && pwd)
only=${P:-${1:-}}
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-600}

for tool in yosys sby yices-smt2 bitwuzla yosys-abc; do
  command -v "$tool" >/dev/null || {
    echo "formal: $tool is not on PATH"
    exit 1
  }
done

selected=$(grep -v -E '^[[:space:]]*(#|$)' "$list" | awk -v only="$only" 'only == "" || $1 == only')
if [ -z "$selected" ]; then
  echo "formal: no proof selected from $list${only:+ ($only)}" >&2
  exit 1
fi

# One task in its own folder, with its wall and process time kept
run_one() {
  local name=$1 task=$2 dir=$out/$1_$2 status
  rm -rf "$dir"
  status=0
  (cd "$here" && timeout "$limit" sby -f -d "$dir" "$name.sby" "$task" >"$out/$name.$task.log" 2>&1) || status=$?
  if [ "$status" -eq 124 ]; then
    echo "timeout after $limit s" >"$out/$name.$task.result"
  elif grep -q 'DONE (PASS, rc=0)' "$out/$name.$task.log"; then
    echo pass >"$out/$name.$task.result"
  else
    grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$out/$name.$task.log" | tail -n 1 >"$out/$name.$task.result" || true
    [ -s "$out/$name.$task.result" ] || echo "error, see $out/$name.$task.log" >"$out/$name.$task.result"
  fi
}
export -f run_one
export here out limit

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one <<<"$selected"

passed=0
failed=0
open=0
while read -r name task; do
  result=$(cat "$out/$name.$task.result")
  seconds=$(grep -o 'Elapsed clock time \[H:MM:SS (secs)\]: [0-9:]* ([0-9]*)' "$out/$name.$task.log" |
    tail -n 1 | sed -E 's/.*\(([0-9]*)\)/\1/')
  reason=$(awk -v name="$name" -v task="$task" '$1 == name && $2 == task { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$open_list")
  if [ "$result" = pass ]; then
    passed=$((passed + 1))
    echo "proof $name $task: passed in ${seconds:-?} s"
  elif [ -n "$reason" ]; then
    open=$((open + 1))
    echo "proof $name $task: open, $result ($reason)"
  else
    failed=$((failed + 1))
    echo "proof $name $task: FAILED, $result, see $out/$name.$task.log"
  fi
done <<<"$selected"

echo "formal: $passed passed, $failed failed, $open open"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Regression runner for the lines of the test list
set -euo pipefail

list=${TEST_LIST:-dv/tests/cases/regress.list}
known_list=${TEST_KNOWN:-dv/tests/cases/known_fail.list}
out=${TEST_OUT:-build/test}
only=${T:-}
jobs=${TEST_JOBS:-$(nproc)}
: "${SIM_CHECK:?SIM_CHECK is set by tools/tools.mk}"
: "${SIM_RUN:?SIM_RUN is set by tools/tools.mk}"
export SIM_CHECK SIM_RUN out

# One test: build check, then the run, result in its own folder
run_one() {
  local name=$1 files=$2 top=$3 seed=$4
  shift 4
  local dir=$out/$name check run
  rm -rf "$dir"
  mkdir -p "$dir"
  check=${SIM_CHECK//\{files\}/$files}
  check=${check//\{top\}/$top}
  run=${SIM_RUN//\{files\}/$files}
  run=${run//\{top\}/$top}
  run=${run//\{seed\}/$seed}
  echo "$check $*" >"$dir/command"
  echo "$run $*" >>"$dir/command"
  if ! $check "$@" >"$dir/build.log" 2>&1; then
    echo error >"$dir/result"
  elif $run "$@" >"$dir/sim.log" 2>&1 && grep -q '^PASS' "$dir/sim.log"; then
    echo pass >"$dir/result"
  else
    echo fail >"$dir/result"
  fi
}
export -f run_one

# Selected lines, comments and blank lines dropped
selected=$(grep -v -E '^[[:space:]]*(#|$)' "$list" | awk -v only="$only" 'only == "" || $1 == only')
if [ -z "$selected" ]; then
  echo "no test selected from $list${only:+ (T=$only)}" >&2
  exit 1
fi
duplicates=$(awk '{print $1}' <<<"$selected" | sort | uniq -d)
if [ -n "$duplicates" ]; then
  echo "test names listed twice: $duplicates" >&2
  exit 1
fi

xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one <<<"$selected"

# Report in list order
passed=0
failed=0
known_failed=0
while read -r name _; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo error)
  reason=$(awk -v name="$name" '$1 == name { $1 = ""; sub(/^ /, ""); print; exit }' "$known_list" 2>/dev/null || true)
  known=$(grep -q -E "^$name([[:space:]]|$)" "$known_list" 2>/dev/null && echo yes || echo no)
  case "$result/$known" in
  pass/no)
    echo "PASS   $name"
    passed=$((passed + 1))
    ;;
  pass/yes)
    echo "PASS   $name (listed as known failure, now passes)"
    passed=$((passed + 1))
    ;;
  */yes)
    echo "KNOWN  $name ($reason)"
    known_failed=$((known_failed + 1))
    ;;
  error/no)
    echo "ERROR  $name (does not build, see $out/$name/build.log)"
    failed=$((failed + 1))
    ;;
  *)
    echo "FAIL   $name (see $out/$name/sim.log)"
    failed=$((failed + 1))
    ;;
  esac
done <<<"$selected"

if [ "$known_failed" -ne 0 ]; then
  echo "$known_failed known to fail"
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

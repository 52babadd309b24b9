#!/usr/bin/env bash
# Coverage of the regression in Verilator, one build a configuration
set -euo pipefail

list=${TEST_LIST:-dv/tests/cases/regress.list}
known_list=${TEST_KNOWN:-dv/tests/cases/known_fail.list}
out=${COVERAGE_OUT:-build/coverage}
jobs=${TEST_JOBS:-$(nproc)}
limit=${COVERAGE_TIMEOUT:-3600}
exclusions=${COVERAGE_EXCLUSIONS:-dv/coverage/exclusions.tsv}
: "${COVERAGE_BUILD:?COVERAGE_BUILD is set by the Makefile}"
export out limit

selected=$(grep -v -E '^[[:space:]]*(#|$)' "$list")
rm -rf "$out"
mkdir -p "$out/build" "$out/run"

# Configurations: file list, top and defines, as in the test runner
while read -r name files top seed args; do
  defines=$(tr ' ' '\n' <<<"$args" | grep '^+define+' | sort | xargs || true)
  plusargs=$(tr ' ' '\n' <<<"$args" | grep -v '^+define+' | xargs || true)
  key=$(cksum <<<"$files $top${defines:+ $defines}" | awk '{print $1}')
  echo "$files $top${defines:+ $defines}" >"$out/build/$key.config"
  echo "$name $key $seed${plusargs:+ $plusargs}" >>"$out/tests"
done <<<"$selected"

# Builds, one at a time with every job. The Verilator runtime objects do not
# depend on the design, so later builds take them from the first one.
runtime=
for config in "$out"/build/*.config; do
  key=$(basename "$config" .config)
  read -r files top defines <"$config"
  mkdir -p "$out/build/$key"
  if [ -n "$runtime" ]; then
    cp -p "$runtime"/verilated*.o "$runtime"/verilated*.d "$out/build/$key/"
  fi
  # shellcheck disable=SC2086
  if $COVERAGE_BUILD -j "$jobs" -f "$files" --top-module "$top" $defines \
    --Mdir "$out/build/$key" -o sim >"$out/build/$key.log" 2>&1; then
    echo "coverage build $files $top${defines:+ $defines}: done"
    [ -n "$runtime" ] || runtime=$out/build/$key
  else
    echo "coverage build $files $top${defines:+ $defines}: FAILED, see $out/build/$key.log"
  fi
done

# Runs, with their random start state drawn from the test seed
run_one() {
  local name=$1 key=$2 seed=$3 dir status
  shift 3
  dir=$out/run/$name
  mkdir -p "$dir"
  if [ ! -x "$out/build/$key/sim" ]; then
    echo error >"$dir/result"
    return
  fi
  status=0
  timeout "$limit" "$out/build/$key/sim" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$dir/coverage.dat" "$@" >"$dir/sim.log" 2>&1 || status=$?
  if [ "$status" -eq 0 ] && grep -q '^PASS' "$dir/sim.log" && [ -s "$dir/coverage.dat" ]; then
    echo pass >"$dir/result"
  elif [ "$status" -eq 124 ]; then
    echo timeout >"$dir/result"
  else
    echo fail >"$dir/result"
  fi
}
export -f run_one
xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one <"$out/tests"

# Results; only passing runs count towards coverage
failed=0
data=()
while read -r name _; do
  result=$(cat "$out/run/$name/result" 2>/dev/null || echo error)
  if [ "$result" = pass ]; then
    data+=("$out/run/$name/coverage.dat")
  elif grep -q -E "^$name([[:space:]]|$)" "$known_list" 2>/dev/null; then
    echo "coverage run $name: $result, listed as a known failure"
  else
    echo "coverage run $name: $result, see $out/run/$name/sim.log"
    failed=1
  fi
done <"$out/tests"
echo "coverage runs: ${#data[@]} of $(wc -l <"$out/tests") passed"
[ ${#data[@]} -gt 0 ] || exit 1

verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >"$out/annotate.log" 2>&1
status=0
python3 dv/coverage/report.py "$out/merged.dat" "$exclusions" --missed "$out/missed.txt" \
  | tee "$out/report.txt" || status=$?
echo "missed points by unit: $out/missed.txt, annotated sources: $out/annotated"
[ "$status" -eq 0 ] && [ "$failed" -eq 0 ]

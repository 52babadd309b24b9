#!/usr/bin/env bash
# Coverage of the regression in Verilator, one build a configuration
set -euo pipefail

list=${TEST_LIST:-dv/tests/cases/regress.list}
known_list=${TEST_KNOWN:-dv/tests/cases/known_fail.list}
scope=${COVERAGE_SCOPE:-ci}
ci_list=${COVERAGE_CI_LIST:-dv/coverage/ci.list}
known_coverage=${COVERAGE_KNOWN_FAIL:-dv/coverage/known_fail.list}
short_list=${COVERAGE_KNOWN_SHORT:-dv/coverage/known_short.list}
sizes=${COVERAGE_SIZES:-dv/coverage/sizes.tsv}
out=${COVERAGE_OUT:-build/coverage}
jobs=${TEST_JOBS:-$(nproc)}
limit=${COVERAGE_TIMEOUT:-3600}
exclusions=${COVERAGE_EXCLUSIONS:-dv/coverage/exclusions.tsv}
: "${COVERAGE_BUILD:?COVERAGE_BUILD is set by the Makefile}"
: "${COVERAGE_CXX_OPT:?COVERAGE_CXX_OPT is set by the Makefile}"

for tool in verilator verilator_coverage python3 timeout; do
  command -v "$tool" >/dev/null || { echo "coverage: $tool is not on PATH"; exit 1; }
done
for file in "$list" "$exclusions" "$short_list" "$sizes" "$known_coverage"; do
  [ -f "$file" ] || { echo "coverage: $file is missing"; exit 1; }
done

# The ci scope runs every leaf and unit test and the top-level tests of the
# CI list, the full scope every test of the list
selected=$(grep -v -E '^[[:space:]]*(#|$)' "$list")
case $scope in
full) ;;
ci)
  [ -f "$ci_list" ] || { echo "coverage: $ci_list is missing"; exit 1; }
  picked=$(grep -v -E '^[[:space:]]*(#|$)' "$ci_list")
  while read -r name reason; do
    [ -n "$reason" ] || { echo "coverage: $name in $ci_list has no reason"; exit 1; }
    awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' <<<"$selected" \
      || { echo "coverage: $name of $ci_list is not in $list"; exit 1; }
  done <<<"$picked"
  selected=$(awk 'NR == FNR { keep[$1] = 1; next } $3 != "tb_top" || keep[$1]' \
    <(echo "$picked") - <<<"$selected")
  echo "coverage scope ci: $(grep -c -v ' tb_top ' <<<"$selected" || true) leaf and unit tests," \
    "$(grep -c ' tb_top ' <<<"$selected" || true) top-level tests of $ci_list"
  ;;
*)
  echo "coverage: COVERAGE_SCOPE must be ci or full, not $scope"
  exit 1
  ;;
esac
rm -rf "$out"
mkdir -p "$out/build" "$out/run"
root=$(pwd)
start=$(date +%s)

# Arguments that the coverage run changes for a test, from the sizes table
size_args() {
  awk -F'\t' -v name="$1" '!/^#/ && $1 == name { print $2; exit }' "$sizes"
}

# Configurations: file list, top and defines, as in the test runner
configs=()
while read -r name files top seed args; do
  defines=$(tr ' ' '\n' <<<"$args" | grep '^+define+' | sort | xargs || true)
  plusargs=$(tr ' ' '\n' <<<"$args" | grep -v '^+define+' | xargs || true)
  resized=$(size_args "$name")
  if [ -n "$resized" ]; then
    echo "coverage run $name: $plusargs changed to $resized"
    plusargs=$resized
  fi
  key=$(cksum <<<"$files $top${defines:+ $defines}" | awk '{print $1}')
  if [ ! -f "$out/build/$key.config" ]; then
    echo "$files $top${defines:+ $defines}" >"$out/build/$key.config"
    configs+=("$key")
  fi
  echo "$name $key $seed${plusargs:+ $plusargs}" >>"$out/tests"
done <<<"$selected"

# Builds with the most tests first, and their tests first
ordered=()
while read -r _ key; do
  ordered+=("$key")
done < <(for key in "${configs[@]}"; do echo "$(grep -c " $key " "$out/tests") $key"; done | sort -k1,1nr -s)
largest=${ordered[0]}

# One make target a build step and a test, so that the C++ compiles of
# every build and the runs of finished builds share the jobs.
#
# Make starts a target whose prerequisites have finished only on its next
# pass over the goal list, and a pass waits for a free job at every step it
# starts, so a compile can queue for minutes behind the steps of small
# builds. The largest build therefore verilates and compiles in one recipe,
# with the runtime objects that the other builds copy, and no other compile
# and no run starts before it ends. A failed build step does not stop make,
# so the other builds still run, and it leaves its tests without a result.
{
  echo "SHELL := /bin/bash"
  echo ".PHONY: all"
  for key in "${ordered[@]}"; do
    read -r files top defines <"$out/build/$key.config"
    label="$files $top${defines:+ $defines}"
    dir=build/$key
    verilate="cd $root && $COVERAGE_BUILD -f $files --top-module $top $defines --Mdir $out/$dir -o sim \\
	  >$out/$dir.verilate.log 2>&1 || echo 'coverage build $label: FAILED in Verilator, see $out/$dir.verilate.log'"
    if [ "$key" = "$largest" ]; then
      echo "$dir/.compiled:"
      echo "	@$verilate"
    else
      echo "$dir/.verilated:"
      echo "	@$verilate"
      echo "	@mkdir -p \$(@D) && touch \$@"
      echo "$dir/.compiled: $dir/.verilated build/$largest/.compiled"
      echo "	@cp -p build/$largest/verilated*.o build/$largest/verilated*.d $dir/ 2>/dev/null || true"
    fi
    echo "	+@[ ! -f $dir/V$top.mk ] || { \$(MAKE) --no-print-directory -C $dir -f V$top.mk $COVERAGE_CXX_OPT >$dir.compile.log 2>&1 \\"
    echo "	  && echo 'coverage build $label: done' \\"
    echo "	  || echo 'coverage build $label: FAILED in the C++ compile, see $out/$dir.compile.log'; }"
    echo "	@mkdir -p \$(@D) && touch \$@"
  done
  for key in "${ordered[@]}"; do
    while read -r name _ seed plusargs; do
      echo "TESTS += $name"
      echo "run/$name: build/$key/.compiled | build/$largest/.compiled"
      echo "	@cd $root && dv/coverage/run_one.sh $out $name build/$key/sim $seed $limit $plusargs"
    done < <(awk -v key="$key" '$2 == key' "$out/tests")
  done
  echo "all: $(for key in "${ordered[@]}"; do printf 'build/%s/.compiled ' "$key"; done)\$(addprefix run/,\$(TESTS))"
  echo ".PHONY: \$(addprefix run/,\$(TESTS))"
} >"$out/Makefile"

# Builds with the most tests start first. A build that fails leaves its tests
# without a result, which the check below counts.
status=0
make --no-print-directory -k -j "$jobs" -C "$out" all || status=$?
echo "coverage builds and runs: $(($(date +%s) - start)) s with $jobs jobs, make exit $status"

# Results; only passing runs count towards coverage
failed=0
data=()
while read -r name _; do
  result=$(cat "$out/run/$name/result" 2>/dev/null || echo error)
  if [ "$result" = pass ]; then
    data+=("$out/run/$name/coverage.dat")
    if grep -q -E "^$name([[:space:]]|$)" "$known_coverage"; then
      echo "coverage run $name: passes, but is listed in $known_coverage"
    fi
  elif grep -q -E "^$name([[:space:]]|$)" "$known_list"; then
    echo "coverage run $name: $result, listed as a known failure"
  elif grep -q -E "^$name([[:space:]]|$)" "$known_coverage"; then
    echo "coverage run $name: $result, listed as a known failure in Verilator"
  else
    echo "coverage run $name: $result, see $out/run/$name/sim.log"
    failed=1
  fi
done <"$out/tests"
echo "coverage runs: ${#data[@]} of $(wc -l <"$out/tests") passed," \
  "$(cat "$out"/run/*/seconds 2>/dev/null | awk '{ sum += $1 } END { print sum + 0 }') s of runs in all"
[ ${#data[@]} -gt 0 ] || { echo "coverage: FAILED, no run passed"; exit 1; }

verilator_coverage --write "$out/merged.dat" "${data[@]}" >"$out/merge.log" 2>&1 \
  || { cat "$out/merge.log"; echo "coverage: FAILED to merge the coverage files"; exit 1; }
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >"$out/annotate.log" 2>&1 \
  || { cat "$out/annotate.log"; echo "coverage: FAILED to annotate the sources"; exit 1; }
report=0
python3 dv/coverage/report.py "$out/merged.dat" "$exclusions" --known-short "$short_list" \
  --missed "$out/missed.txt" | tee "$out/report.txt" || report=$?
echo "missed points by unit: $out/missed.txt, annotated sources: $out/annotated"
echo "coverage: $(($(date +%s) - start)) s in all"
if [ "$report" -ne 0 ] || [ "$failed" -ne 0 ]; then
  echo "coverage: FAILED"
  exit 1
fi
echo "coverage: passed"

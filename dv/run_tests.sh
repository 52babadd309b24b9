#!/usr/bin/env bash
# Regression runner for the lines of the test list
set -euo pipefail

list=${TEST_LIST:-dv/tests/cases/regress.list}
known_list=${TEST_KNOWN:-dv/tests/cases/known_fail.list}
out=${TEST_OUT:-build/test}
only=${T:-}
jobs=${TEST_JOBS:-$(nproc)}
: "${SIM_CHECK:?SIM_CHECK is set by tools/tools.mk}"
: "${SIM_BATCH:?SIM_BATCH is set by tools/tools.mk}"
: "${SIM_ROW:?SIM_ROW is set by tools/tools.mk}"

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

# A configuration is a file list, a top and the line's defines. Its tests
# share one build, so the design's random start state is drawn from a seed of
# the configuration (a checksum of its text) instead of the test seed.
config_of() {
  local files=$1 top=$2 arg defines=()
  shift 2
  for arg in "$@"; do
    [[ $arg == +define+* ]] && defines+=("$arg")
  done
  printf '%s %s' "$files" "$top"
  if [ ${#defines[@]} -gt 0 ]; then
    printf ' %s' $(printf '%s\n' "${defines[@]}" | sort)
  fi
  echo
}

batches=$out/.batches
rm -rf "$batches"
mkdir -p "$batches"
while read -r name files top seed args; do
  rm -rf "${out:?}/$name"
  mkdir -p "$out/$name"
  # shellcheck disable=SC2086
  config=$(config_of "$files" "$top" $args)
  state=$(cksum <<<"$config" | awk '{print $1 % 1000000}')
  row=${SIM_ROW//\{top\}/$top}
  row=${row//\{seed\}/$seed}
  row=${row//\{state\}/$state}
  group=$(cksum <<<"$files $top" | awk '{print $1}')
  [ -f "$batches/$group.head" ] || echo "$files $top" >"$batches/$group.head"
  # Defines in sorted order, so that lines listing them in another order share a build
  # shellcheck disable=SC2086
  echo "$row ${config#"$files $top"} $(printf '%s\n' $args | grep -v '^+define+' | xargs)" >>"$batches/$group.rows"
  echo "$name" >>"$batches/$group.names"
  echo "$config" >>"$batches/$group.configs"
done <<<"$selected"

# Each file list and top runs as one batch, which builds each configuration
# once and runs its rows from that build
for head in "$batches"/*.head; do
  group=${head%.head}
  read -r files top <"$head"
  check=${SIM_CHECK//\{files\}/$files}
  check=${check//\{top\}/$top}
  batch=${SIM_BATCH//\{files\}/$files}
  batch=${batch//\{top\}/$top}
  batch=${batch//\{rows\}/$group.rows}
  batch=${batch//\{out\}/$group.out}
  batch=${batch//\{jobs\}/$jobs}

  # Build check once a configuration
  sort -u "$group.configs" | while read -r _ _ defines; do
    key=$(cksum <<<"$defines" | awk '{print $1}')
    # shellcheck disable=SC2086
    if $check $defines >"$group.check.$key.log" 2>&1; then
      echo pass >"$group.check.$key"
    else
      echo error >"$group.check.$key"
    fi
  done

  $batch >"$group.log" 2>&1 || true
  row=0
  while read -r name; do
    config=$(sed -n "$((row + 1))p" "$group.configs")
    read -r _ _ defines <<<"$config"
    key=$(cksum <<<"$defines" | awk '{print $1}')
    dir=$out/$name
    echo "$check $defines" >"$dir/command"
    echo "$batch (row $row: $(sed -n "$((row + 1))p" "$group.rows"))" >>"$dir/command"
    cp "$group.check.$key.log" "$dir/build.log"
    status=$(awk -v row="$row" '$1 == row { $1 = ""; sub(/^ /, ""); print; exit }' "$group.out/records.txt" 2>/dev/null || true)
    cat "$group.out/rows/$row/stdout" "$group.out/rows/$row/stderr" >"$dir/sim.log" 2>/dev/null || true
    if [ "$(cat "$group.check.$key")" != pass ]; then
      echo error >"$dir/result"
    elif [ "$status" = "V EXIT status=0" ] && grep -q '^PASS' "$dir/sim.log"; then
      echo pass >"$dir/result"
    else
      echo fail >"$dir/result"
    fi

    # A failing run can print an assertion every cycle until the watchdog,
    # so its log is cut to its first 8 MB and the batch's copy removed
    size=$(stat -c %s "$dir/sim.log" 2>/dev/null || echo 0)
    if [ "$size" -gt $((8 << 20)) ]; then
      head -c $((8 << 20)) "$dir/sim.log" >"$dir/sim.log.cut"
      echo "(log cut at 8 MB of $size bytes)" >>"$dir/sim.log.cut"
      mv "$dir/sim.log.cut" "$dir/sim.log"
    fi
    rm -f "$group.out/rows/$row/stdout" "$group.out/rows/$row/stderr"
    row=$((row + 1))
  done <"$group.names"
done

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

#!/usr/bin/env bash
# Runs mutants of the table against their tests
#   dv/mutants/run.sh        every row, then the verdict
#   dv/mutants/run.sh ID     one row
# A survivor listed in equivalent.tsv counts as equivalent only when its proof
# passes in the same run, against the same mutated copy.
set -euo pipefail

root=$(pwd)
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
waivers=${MUTANT_WAIVERS:-dv/mutants/waivers.tsv}
equivalent=${MUTANT_EQUIVALENT:-dv/mutants/equivalent.tsv}
# The L1 TLB's equivalence proof takes about six minutes on a busy machine,
# so proofs get twenty before they count as failed.
proof_time=${MUTANT_PROOF_TIME:-1200}
list=${TEST_LIST:-dv/tests/cases/regress.list}
out=${MUTANT_DIR:-build/mutants}
jobs=${MUTANT_JOBS:-$(nproc)}
: "${SIM_RUN:?SIM_RUN is set by tools/tools.mk, run through make}"

# A copy of the tree whose rtl/ is real and the rest linked
make_tree() {
  local dir=$1 entry
  rm -rf "$dir"
  mkdir -p "$dir"
  for entry in "$root"/*; do
    case ${entry##*/} in rtl | build) ;; *) ln -s "$entry" "$dir/${entry##*/}" ;; esac
  done
  cp -r "$root/rtl" "$dir/rtl"
}

# Runs one listed test inside a tree and prints its result
run_test() {
  local dir=$1 name=$2
  awk -v name="$name" '$1 == name' "$root/$list" >"$dir/test.list"
  [ -s "$dir/test.list" ] || {
    echo error
    return
  }
  (cd "$dir" && TEST_LIST=test.list TEST_KNOWN=/dev/null TEST_OUT=out T= TEST_JOBS=1 dv/run_tests.sh >run.log 2>&1) || true
  cat "$dir/out/$name/result" 2>/dev/null || echo error
}

# Proof of a listed survivor, with the clean tree as gold and the copy as gate.
# A proof that does not read the mutated file from the gate tree cannot pass.
prove() {
  local id=$1 dir=$2 file=$3 proof work
  proof=$(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { print $2 }' "$root/$equivalent")
  [ -n "$proof" ] && [ -f "$root/$proof" ] || return 1
  grep -qF "gate/${file#rtl/}" "$root/$proof" || return 1
  work=$dir/proof
  rm -rf "$work"
  mkdir -p "$work"
  ln -s "$root" "$work/gold"
  ln -s .. "$work/gate"
  cp "$root/$proof" "$work/"
  (cd "$work" && timeout "$proof_time" sby -f "${proof##*/}" >sby.log 2>&1)
}

run_one() {
  local id=$1 file line old new name dir current
  IFS=$'\t' read -r _ file line old new name < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  dir=$out/$id
  make_tree "$dir"
  current=$(sed -n "${line}p" "$root/$file")
  if [[ $file != rtl/* ]]; then
    echo "error: not under rtl/" >"$dir/status"
  elif [ "$current" != "$old" ]; then
    echo "error: line gone" >"$dir/status"
  else
    awk -v line="$line" -v new="$new" 'NR == line { print new; next } { print }' "$root/$file" >"$dir/$file"
    case $(run_test "$dir" "$name") in
    fail) echo killed >"$dir/status" ;;
    pass)
      if prove "$id" "$dir" "$file"; then
        echo equivalent >"$dir/status"
      else
        echo survived >"$dir/status"
      fi
      ;;
    *) echo "error: does not build" >"$dir/status" ;;
    esac
  fi
  printf '%-5s %-10s %s:%s by %s\n' "$id" "$(cat "$dir/status")" "$file" "$line" "$name"
}

if [ $# -gt 0 ]; then
  run_one "$1"
  exit
fi

ids=$(awk -F'\t' 'NR > 1 && $1 != "" { print $1 }' "$table")
if [ -z "$ids" ]; then
  echo "mutants: the table has no rows yet, draw them with dv/mutants/draw.sh"
  exit 1
fi
if [ "$(awk -F'\t' 'NR > 1 && $1 != ""' "$waivers" | wc -l)" -gt 2 ]; then
  echo "mutants: at most two waivers are allowed"
  exit 1
fi

# Every named test must pass on the clean tree first
mkdir -p "$out"
clean_failed=0
for name in $(awk -F'\t' 'NR > 1 { print $6 }' "$table" | sort -u); do
  make_tree "$out/clean.$name"
  result=$(run_test "$out/clean.$name" "$name")
  if [ "$result" != pass ]; then
    echo "mutants: test $name does not pass on the clean design ($result)"
    clean_failed=1
  fi
done
[ "$clean_failed" -eq 0 ] || exit 1

export root table list out equivalent proof_time
export -f make_tree run_test prove run_one
xargs -P "$jobs" -n 1 bash -c 'run_one "$1"' run_one <<<"$ids"

# Verdict
killed=0
equivalent_count=0
survived=0
waived=0
errors=0
for id in $ids; do
  status=$(cat "$out/$id/status")
  case $status in
  killed) killed=$((killed + 1)) ;;
  equivalent) equivalent_count=$((equivalent_count + 1)) ;;
  survived)
    if awk -F'\t' -v id="$id" 'NR > 1 && $1 == id { found = 1 } END { exit !found }' "$waivers"; then
      waived=$((waived + 1))
    else
      if [ -d "$out/$id/proof" ]; then
        echo "mutants: $id survived and its proof did not pass, see $out/$id/proof/sby.log"
      else
        echo "mutants: $id survived and is not waived"
      fi
      survived=$((survived + 1))
    fi
    ;;
  *)
    echo "mutants: $id $status"
    errors=$((errors + 1))
    ;;
  esac
done
echo "$killed killed, $equivalent_count equivalent, $survived survived, $waived waived, $errors errors"
[ "$survived" -eq 0 ] && [ "$errors" -eq 0 ]

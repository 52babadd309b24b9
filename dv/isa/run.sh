#!/usr/bin/env bash
# Cross-check of single-stage translation against Spike
set -euo pipefail

cases=${ISA_CASES:-dv/tests/cases/isa}
plants=${ISA_PLANTS:-dv/isa/plants.tsv}
out=${ISA_OUT:-build/isa}
cross=${RISCV_PREFIX:-riscv64-unknown-elf-}
spike_time=${ISA_SPIKE_TIME:-60}
: "${SIM_MODEL:?SIM_MODEL is set by tools/tools.mk, run through make}"

cflags=(-march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany -mno-relax -O2 -ffreestanding
  -nostdlib -nostartfiles -fno-builtin -Wall -Wextra -Werror -Wl,--no-warn-rwx-segments)
spike_flags=(--isa=rv64imac_zicsr_zifencei -m0x80000000:0x80000000)

# Predicts with the model from one case and runs Spike on the tables of
# another, then compares. Prints same, differ or the step that failed.
cross_check() {
  local dir=$1 model_case=$2 program_case=$3 model
  rm -rf "$dir"
  mkdir -p "$dir"
  model=${SIM_MODEL//\{files\}/dv/isa/tb_isa.f}
  model=${model//\{top\}/tb_isa}
  model=${model//\{seed\}/1}
  if ! $model +MODEL_CASE="$model_case" +PROGRAM_CASE="$program_case" +OUT="$dir" >"$dir/model.log" 2>&1 ||
    ! grep -q '^PASS' "$dir/model.log"; then
    echo "error: model, see $dir/model.log"
    return
  fi
  if ! "${cross}gcc" "${cflags[@]}" -T dv/tests/fixtures/isa/link.ld -I "$dir" -o "$dir/case.elf" \
    dv/tests/fixtures/isa/start.S dv/tests/fixtures/isa/main.c >"$dir/build.log" 2>&1; then
    echo "error: program does not build, see $dir/build.log"
    return
  fi
  if ! timeout "$spike_time" spike "${spike_flags[@]}" "$dir/case.elf" >"$dir/spike.txt" 2>"$dir/spike.log"; then
    echo "error: Spike failed, see $dir/spike.log"
    return
  fi
  if diff "$dir/expected.txt" "$dir/spike.txt" >"$dir/diff.txt"; then
    echo same
  else
    echo differ
  fi
}

failed=0

# Every case must agree
agreed=0
count=0
for case_file in "$cases"/*.case; do
  [ -e "$case_file" ] || continue
  name=$(basename "$case_file" .case)
  count=$((count + 1))
  result=$(cross_check "$out/$name" "$case_file" "$case_file")
  if [ "$result" = same ]; then
    echo "PASS   isa_$name ($(wc -l <"$out/$name/expected.txt") accesses)"
    agreed=$((agreed + 1))
  else
    echo "FAIL   isa_$name ($result)"
    [ -s "$out/$name/diff.txt" ] && sed 's/^/       /' "$out/$name/diff.txt"
    failed=1
  fi
done
if [ "$count" -eq 0 ]; then
  echo "isa: no cases in $cases"
  exit 1
fi

# Every planted disagreement must be caught at the access it names
caught=0
planted=0
while IFS=$'\t' read -r id case_name old new access _; do
  planted=$((planted + 1))
  dir=$out/plant.$id
  mkdir -p "$dir.input"
  copy=$dir.input/$case_name.case
  if ! grep -qxF -- "$old" "$cases/$case_name.case"; then
    echo "FAIL   plant $id (its line is not in $case_name)"
    failed=1
    continue
  fi
  awk -v old="$old" -v new="$new" '$0 == old { print new; next } { print }' "$cases/$case_name.case" >"$copy"
  result=$(cross_check "$dir" "$cases/$case_name.case" "$copy")
  if [ "$result" = differ ] && grep -q "^[<>] $access " "$dir/diff.txt"; then
    echo "PASS   plant $id caught at access $access of $case_name"
    caught=$((caught + 1))
  else
    echo "FAIL   plant $id not caught at access $access of $case_name ($result)"
    failed=1
  fi
done < <(tail -n +2 "$plants")

echo "isa: $agreed of $count cases agree with Spike, $caught of $planted planted disagreements caught"
exit "$failed"

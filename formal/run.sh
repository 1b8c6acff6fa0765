#!/usr/bin/env bash
# =============================================================================
# run.sh : run the formal proofs and their fault checks
# =============================================================================
# Usage: run.sh [OUTDIR]. Every task of every formal/<unit>/<unit>.sby must
# end in PASS, except a task of known_failures.tsv, which must end in FAIL on
# its listed assertion. Every fault of faults.tsv, applied to a copy of its
# RTL file, must end in FAIL. A missing tool, an error, an unknown result or
# a time-out fails the run. FORMAL_JOBS sets the parallel runs (default 2).
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=$(realpath -m "${1:-build/formal}")
jobs=${FORMAL_JOBS:-2}
limit=${FORMAL_TIMEOUT:-900}
export TMPDIR=/tmp

# -----------------------------------------------------------------------------
# Tools
# -----------------------------------------------------------------------------
missing=0
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 python3 timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: missing tool $tool"
    missing=1
  fi
done
if ! yosys -q -p "help read_slang" > /dev/null 2>&1; then
  echo "formal: yosys has no read_slang"
  missing=1
fi
if [ "$missing" = 1 ]; then
  exit 1
fi

rm -rf "$out"
mkdir -p "$out/results"

# -----------------------------------------------------------------------------
# One task: result, proof kind and time
# -----------------------------------------------------------------------------
# Prints one line and writes it to results/. The third argument is the result
# that counts as a success (PASS for a proof, FAIL for a fault).
run_task() {
  local unit_dir=$1 unit=$2 task=$3 want=$4 name=$5 expect=${6:-}
  local work="$out/run/$name"
  local start end status kind depth

  start=$(date +%s)
  (cd "$unit_dir" && timeout "$limit" sby -f -d "$work" "$unit.sby" "$task") \
    > "$out/run/$name.log" 2>&1
  end=$(date +%s)

  status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$out/run/$name.log" | tail -n 1)
  if [ -z "$status" ]; then
    status=TIMEOUT
  fi

  depth=$(sed -n 's/^depth *\([0-9]*\)/\1/p' "$work/config.sby" 2> /dev/null | head -n 1)
  if grep -q "(abc pdr)" "$out/run/$name.log"; then
    kind="unbounded, abc pdr"
  elif grep -q "^mode cover" "$work/config.sby" 2> /dev/null; then
    kind="cover, depth ${depth:-20}"
  elif grep -q "^mode prove" "$work/config.sby" 2> /dev/null; then
    kind="unbounded, k-induction depth ${depth:-20}"
  else
    kind="bounded, depth ${depth:-20}"
  fi

  local failed
  failed=$(sed -n 's/.*failed assertion \([^ ]*\).*/\1/p' "$out/run/$name.log" \
    | head -n 1 | sed 's/^[^.]*\.//; s/\\//')
  local verdict
  if [ "$status" = "$want" ] && { [ -z "$expect" ] || [ "$failed" = "$expect" ]; }; then
    verdict=ok
  else
    verdict=BAD
  fi
  if [ -n "$expect" ]; then
    failed="$failed (known failure)"
  fi
  printf '%-4s %-40s %-8s %-36s %4ss %s\n' "$verdict" "$name" "$status" \
    "$kind" "$((end - start))" "$failed" | tee "$out/results/$name"
}
export -f run_task
export out limit

mkdir -p "$out/run"

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
echo "formal: proofs (expected PASS, known failures FAIL)"
list="$out/proofs.txt"
: > "$list"
for sby_file in formal/*/*.sby; do
  unit=$(basename "$sby_file" .sby)
  unit_dir="$root/$(dirname "$sby_file")"
  for task in $(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/p}' "$sby_file" | awk '{print $1}'); do
    expect=$(awk -F'\t' -v t="$unit.$task" '$1 == t {print $2}' formal/known_failures.tsv)
    if [ -n "$expect" ]; then
      echo "$unit_dir $unit $task FAIL $unit.$task $expect" >> "$list"
    else
      echo "$unit_dir $unit $task PASS $unit.$task" >> "$list"
    fi
  done
done
xargs -r -P "$jobs" -L 1 bash -c 'run_task "$@"' _ < "$list"

# -----------------------------------------------------------------------------
# Faults: each applied to a copy, each proof must fail
# -----------------------------------------------------------------------------
echo "formal: faults on copies of the RTL (expected FAIL)"
list="$out/faults.txt"
: > "$list"
while IFS=$'\t' read -r id unit task file old new; do
  if [ "$id" = "id" ] || [ -z "$id" ]; then
    continue
  fi
  copy="$out/faults/$id"
  mkdir -p "$copy/formal"
  cp -r rtl "$copy/rtl"
  cp -r "formal/$unit" "$copy/formal/$unit"
  if ! python3 - "$copy/$file" "$old" "$new" <<'PYEOF'
import sys
path, old, new = sys.argv[1:4]
lines = open(path).read().split("\n")
hits = [i for i, line in enumerate(lines) if line.strip() == old]
if len(hits) != 1:
    sys.exit(1)
line = lines[hits[0]]
lines[hits[0]] = line[:len(line) - len(line.lstrip())] + new
open(path, "w").write("\n".join(lines))
PYEOF
  then
    printf '%-4s %-40s %-8s\n' BAD "fault.$id" "NOLINE" | tee "$out/results/fault.$id"
    continue
  fi
  echo "$copy/formal/$unit $unit $task FAIL fault.$id" >> "$list"
done < formal/faults.tsv
xargs -r -P "$jobs" -L 1 bash -c 'run_task "$@"' _ < "$list"

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
total=$(cat "$out"/results/* | wc -l)
bad=$(cat "$out"/results/* | grep -c '^BAD' || true)
echo "formal: $((total - bad)) of $total as expected"
if [ "$bad" != 0 ] || [ "$total" = 0 ]; then
  exit 1
fi

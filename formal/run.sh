#!/usr/bin/env bash
# =============================================================================
# run.sh : run the formal proofs and their fault checks
# =============================================================================
# Usage: run.sh [OUTDIR]. Every task of every formal/<unit>/<unit>.sby must
# end in PASS, except a task of known_failures.tsv, which must end in FAIL on
# its listed assertion. Every fault of faults.tsv, applied to a copy of its
# RTL file, must end in FAIL on the assertions its row of the fault table in
# README.md accepts. A missing tool, an error, an unknown result or a
# time-out fails the run. FORMAL_JOBS sets the parallel runs (default 2), and
# FORMAL_UNITS limits the run to the proofs and faults of the listed units.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=$(realpath -m "${1:-build/formal}")
jobs=${FORMAL_JOBS:-2}
# iterctl.settle_osd took 317 s alone at a load of 13 to 19 and passed the
# 900 s limit beside the suite and three layouts, so a task gets 1,800 s
limit=${FORMAL_TIMEOUT:-1800}
units=${FORMAL_UNITS:-}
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
# Prints one line and writes it to results/. The fourth argument is the result
# that counts as a success (PASS for a proof, FAIL for a fault). The sixth,
# when given, lists the accepted assertions separated by commas, and every
# assertion the run reports failed must then be one of them. An index written
# [*] accepts every instance of a generate loop.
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

  local failed verdict=ok assertion generic
  local -a names
  failed=$(sed -n 's/.*failed assertion \([^ ]*\).*/\1/p' "$out/run/$name.log" \
    | sed 's/^[^.]*\.//; s/\\//' | sort -u | paste -sd, -)
  if [ "$status" != "$want" ]; then
    verdict=BAD
  fi

  # every reported assertion accepted
  if [ -n "$expect" ]; then
    if [ -z "$failed" ]; then
      verdict=BAD
    fi
    IFS=, read -r -a names <<< "$failed"
    for assertion in "${names[@]}"; do
      generic=$(sed 's/\[[0-9]*\]/[*]/g' <<< "$assertion")
      if [[ ",$expect," != *",$assertion,"* && ",$expect," != *",$generic,"* ]]; then
        verdict=BAD
      fi
    done
  fi
  if [ -n "$expect" ] && [[ "$name" != fault.* ]]; then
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
  if [ -n "$units" ] && [[ " $units " != *" $unit "* ]]; then
    continue
  fi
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
  if [ -n "$units" ] && [[ " $units " != *" $unit "* ]]; then
    continue
  fi

  # accepted assertions from the fault table
  if ! expect=$(python3 - formal/README.md "$id" "$unit.$task" <<'PYEOF'
import re
import sys
readme, fault, task = sys.argv[1:4]
parts = re.split(r"^## [0-9]+ Deliberate faults$", open(readme).read(), flags=re.M)
text = parts[-1].split("\n## ")[0] if len(parts) == 2 else ""
rows = [[cell.strip() for cell in line.strip().strip("|").split("|")]
        for line in text.splitlines() if line.startswith("|")]
rows = [row for row in rows if row[0] == fault]
names = re.findall(r"`([^`]+)`", rows[0][-1]) if len(rows) == 1 else []
if len(rows) != 1 or rows[0][1] != task or not names:
    sys.exit(1)
print(",".join(names))
PYEOF
  ); then
    printf '%-4s %-40s %-8s\n' BAD "fault.$id" "NOROW" | tee "$out/results/fault.$id"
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
  echo "$copy/formal/$unit $unit $task FAIL fault.$id $expect" >> "$list"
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

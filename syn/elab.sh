#!/usr/bin/env bash
# =============================================================================
# elab.sh : Yosys elaboration checks of the whole design
# =============================================================================
# Usage: elab.sh OUTDIR. Fails on a latch, a combinational loop, an undriven
# or multiply driven net. The small instance always runs; ELAB_FULL=1 adds
# the full-size parameters, which take about ten minutes.
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
export TMPDIR=/tmp

small="-G N_MAX=8 -G M_MAX=8 -G W_MAX=3 -G G_MAX=4 -G K_MAX=4 -G NCP=1 -G MSG_WORDS=64"

run() {
  local name=$1
  local params=$2
  local log="$out/$name.log"
  yosys -l "$log" -q -p "
    read_slang -D SYNTHESIS --unroll-limit=200000 --top tol_top $params -f rtl/tol_top.f
    hierarchy -check -top tol_top
    proc
    opt_clean
    select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
    check -assert
  " > /dev/null
  echo "elab $name: no latch, loop, undriven or multiply driven net"
}

run small "$small"
if [ "${ELAB_FULL:-0}" = "1" ]; then
  run full ""
fi

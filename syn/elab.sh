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

# RAM macros as cells, which the wrappers instantiate above 4,096 bits
: "${FLOW_HOME:?elab: FLOW_HOME is not set}"
macro_cells="fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
  fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32"
read_macros=""
blackboxes=""
for cell in $macro_cells; do
  lib=$FLOW_HOME/platforms/asap7/lib/NLDM/$cell.lib
  [ -f "$lib" ] || { echo "elab: missing $lib" >&2; exit 1; }
  read_macros="$read_macros read_liberty -lib $lib;"
  blackboxes="$blackboxes --blackboxed-module $cell"
done

small="-G N_MAX=8 -G M_MAX=8 -G W_MAX=3 -G G_MAX=4 -G K_MAX=4 -G NCP=1 -G MSG_WORDS=64"

run() {
  local name=$1
  local params=$2
  local log="$out/$name.log"
  yosys -l "$log" -q -p "
    $read_macros
    read_slang -D SYNTHESIS --unroll-limit=200000 --top tol_top $params $blackboxes -f rtl/tol_top.f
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

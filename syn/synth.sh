#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and static timing of units and top
# =============================================================================
# Usage: synth.sh OUTDIR [DESIGN...]. With no DESIGN every unit and tol_top
# run. SYN_RTL points at another copy of rtl/, SYN_TIMEOUT bounds each step
# in seconds, SYN_ABC picks the platform's abc script and SYN_JOBS runs that
# many designs at once. SYN_FROM=sta times the netlists of an earlier run
# again. Fails when a step fails, a report is missing, a memory over 4,096
# bits is left or a slack is negative.
set -euo pipefail

out=${1:?usage: synth.sh OUTDIR [DESIGN...]}
shift
designs=("$@")
if [ ${#designs[@]} -eq 0 ]; then
  designs=(tol_top tol_cnp tol_vnp tol_msgmem_arb tol_msgmem tol_gkp_llr
           tol_graph_seq tol_graph_hazard tol_graph tol_iterctl tol_decimate
           tol_ingest tol_window tol_commit tol_csr tol_bp_engine)
fi

syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
rtl=$(cd "${SYN_RTL:-rtl}" && pwd)
timeout_s=${SYN_TIMEOUT:-0}
jobs=${SYN_JOBS:-1}
from=${SYN_FROM:-synth}
case $from in
  synth | sta) ;;
  *) echo "synth: SYN_FROM must be synth or sta" >&2; exit 1 ;;
esac

# The platform's speed script did not finish tol_ingest (20,000 gates) in
# 27 minutes, so the area script is the default.
abc_script=${SYN_ABC:-area}
case $abc_script in
  area | speed) ;;
  *) echo "synth: SYN_ABC must be area or speed" >&2; exit 1 ;;
esac

# abc can hang with an unset TERM or a long TMPDIR
export TMPDIR=/tmp
export TERM=${TERM:-dumb}
export NUM_CORES=${NUM_CORES:-$(nproc)}

# =============================================================================
# Tools and platform
# =============================================================================
for tool in yosys sta python3 /usr/bin/time; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
: "${FLOW_HOME:?synth: FLOW_HOME is not set}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

corner_libs() {
  local corner=$1
  echo "$lib_dir/asap7sc7p5t_AO_RVT_${corner}_nldm_211120.lib.gz" \
       "$lib_dir/asap7sc7p5t_INVBUF_RVT_${corner}_nldm_220122.lib.gz" \
       "$lib_dir/asap7sc7p5t_OA_RVT_${corner}_nldm_211120.lib.gz" \
       "$lib_dir/asap7sc7p5t_SIMPLE_RVT_${corner}_nldm_211120.lib.gz" \
       "$lib_dir/asap7sc7p5t_SEQ_RVT_${corner}_nldm_220123.lib"
}
slow_libs=$(corner_libs SS)
fast_libs=$(corner_libs FF)

# RAM macros instantiated by the wrappers, one Liberty view each
macro_libs=""
for macro in fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
             fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_256x32; do
  macro_libs="$macro_libs $lib_dir/$macro.lib"
done

for lib in $slow_libs $fast_libs $macro_libs; do
  [ -f "$lib" ] || { echo "synth: missing $lib" >&2; exit 1; }
done

# tol_top keeps the units as hierarchy, so abc maps one unit at a time; the
# netlist is timed flattened by OpenSTA
top_units="tol_csr tol_ingest tol_gkp_llr tol_window tol_commit tol_bp_engine
  tol_graph tol_msgmem tol_vnp tol_cnp tol_iterctl tol_decimate"
top_keep=""
for unit in $top_units; do
  top_keep="$top_keep $unit\$*"
done

# =============================================================================
# Source list
# =============================================================================
mkdir -p "$out"
out=$(cd "$out" && pwd)
sed "s#^rtl/#$rtl/#" "$rtl/tol_top.f" > "$out/sources.f"
period=$(awk '$1 == "set" && $2 == "clock_period" {print $3}' "$syn_dir/tol_top.sdc")
[ -n "$period" ] || { echo "synth: no clock_period in tol_top.sdc" >&2; exit 1; }

# =============================================================================
# One design
# =============================================================================
sta_run() {
  local module=$1
  local netlist=$2
  local dir=$3
  STA_TOP=$module STA_NETLIST=$netlist STA_SDC=$syn_dir/tol_top.sdc \
  STA_SLOW_LIBS=$slow_libs STA_FAST_LIBS=$fast_libs STA_MACRO_LIBS=$macro_libs \
  STA_OUT=$dir \
    /usr/bin/time -v -o "$dir/sta.time" \
    timeout "$timeout_s" sta -no_splash -no_init -exit "$syn_dir/sta.tcl" \
    > "$dir/sta.log" 2>&1 || { echo "synth: sta failed in $dir" >&2; return 1; }
  grep -q "^sta done" "$dir/sta.log" || { echo "synth: sta did not finish in $dir" >&2; return 1; }
}

run_design() {
  local design=$1
  local dir=$out/$design
  local start=$SECONDS

  if [ "$from" = synth ]; then
    rm -rf "$dir"
    mkdir -p "$dir"
    local keep=""
    [ "$design" = tol_top ] && keep=$top_keep
    SYN_TOP=$design SYN_FILELIST=$out/sources.f SYN_OUT=$dir SYN_PERIOD=$period \
    SYN_LIBS=$slow_libs SYN_DFF_LIB=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    SYN_MACRO_LIBS=$macro_libs SYN_KEEP=$keep SYN_ABC=$abc_script \
      /usr/bin/time -v -o "$dir/yosys.time" \
      timeout "$timeout_s" yosys -q -l "$dir/yosys.log" -c "$syn_dir/synth.tcl" \
      > /dev/null || { echo "synth $design: yosys failed" >&2; return 1; }
    echo "synth $design: yosys $((SECONDS - start)) s"
  fi
  [ -f "$dir/netlist.v" ] || { echo "synth $design: no netlist" >&2; return 1; }

  start=$SECONDS
  sta_run "$design" "$dir/netlist.v" "$dir" || return 1
  echo "synth $design: sta $((SECONDS - start)) s"

  # each kept unit of tol_top is timed alone from its part of the netlist
  if [ "$design" = tol_top ]; then
    rm -rf "$dir/units"
    python3 "$syn_dir/split_netlist.py" "$dir/netlist.v" "$dir/units" $top_units \
      > "$dir/units.txt" || { echo "synth $design: netlist split failed" >&2; return 1; }
    local label
    while read -r label; do
      sta_run "$(cat "$dir/units/$label/module")" "$dir/units/$label/netlist.v" \
        "$dir/units/$label" || return 1
    done < "$dir/units.txt"
    echo "synth $design: units timed $((SECONDS - start)) s"
  fi
}

status=0
for design in "${designs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  ( run_design "$design"; echo $? > "$out/$design.rc" ) > "$out/$design.run.log" 2>&1 &
done
wait
for design in "${designs[@]}"; do
  cat "$out/$design.run.log"
  if [ "$(cat "$out/$design.rc" 2> /dev/null)" != 0 ]; then
    echo "synth $design: FAILED, see $out/$design" >&2
    status=1
  fi
done

# =============================================================================
# Results
# =============================================================================
python3 "$syn_dir/summary.py" "$out" "${designs[@]}" || status=1
exit $status

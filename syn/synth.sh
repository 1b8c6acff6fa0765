#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis and static timing of units and top
# =============================================================================
# Usage: synth.sh OUTDIR [DESIGN...]. With no DESIGN the units run first and
# tol_top last. SYN_RTL points at another copy of rtl/, SYN_TIMEOUT bounds
# each step in seconds and SYN_ABC picks the platform's abc script. Fails
# when a step fails, a report is missing or a slack is negative.
set -euo pipefail

out=${1:?usage: synth.sh OUTDIR [DESIGN...]}
shift
designs=("$@")
if [ ${#designs[@]} -eq 0 ]; then
  designs=(tol_cnp tol_vnp tol_msgmem_arb tol_msgmem tol_gkp_llr tol_graph_seq
           tol_graph_hazard tol_iterctl tol_decimate tol_ingest tol_window
           tol_commit tol_csr tol_top)
fi

syn_dir=$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)
rtl=$(cd "${SYN_RTL:-rtl}" && pwd)
timeout_s=${SYN_TIMEOUT:-0}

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
for tool in yosys sta python3; do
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
for lib in $slow_libs $fast_libs; do
  [ -f "$lib" ] || { echo "synth: missing $lib" >&2; exit 1; }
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
run_design() {
  local design=$1
  local dir=$out/$design
  rm -rf "$dir"
  mkdir -p "$dir"

  local start=$SECONDS
  SYN_TOP=$design SYN_FILELIST=$out/sources.f SYN_OUT=$dir SYN_PERIOD=$period \
  SYN_LIBS=$slow_libs SYN_DFF_LIB=$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  SYN_SCRIPTS=$syn_dir SYN_ABC=$abc_script \
    timeout "$timeout_s" yosys -q -l "$dir/yosys.log" -c "$syn_dir/synth.tcl" \
    > /dev/null || { echo "synth $design: yosys failed" >&2; return 1; }
  echo "synth $design: yosys $((SECONDS - start)) s"

  local mem_lib=""
  [ -f "$dir/mem_bb.lib" ] && mem_lib=$dir/mem_bb.lib
  start=$SECONDS
  STA_TOP=$design STA_NETLIST=$dir/netlist.v STA_SDC=$syn_dir/tol_top.sdc \
  STA_SLOW_LIBS=$slow_libs STA_FAST_LIBS=$fast_libs STA_MEM_LIB=$mem_lib \
  STA_OUT=$dir \
    timeout "$timeout_s" sta -no_splash -no_init -exit "$syn_dir/sta.tcl" \
    > "$dir/sta.log" 2>&1 || { echo "synth $design: sta failed" >&2; return 1; }
  grep -q "^sta done" "$dir/sta.log" || { echo "synth: sta did not finish for $design" >&2; return 1; }
  echo "synth $design: sta $((SECONDS - start)) s"
}

status=0
for design in "${designs[@]}"; do
  if ! run_design "$design"; then
    echo "synth $design: FAILED, see $out/$design" >&2
    status=1
  fi
done

# =============================================================================
# Results
# =============================================================================
python3 "$syn_dir/summary.py" "$out" "${designs[@]}" || status=1
exit $status

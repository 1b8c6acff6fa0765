#!/usr/bin/env bash
# =============================================================================
# synth.sh : ASAP7 synthesis, repair and timing of every unit
# =============================================================================
# Usage: synth.sh OUTDIR [UNIT...]. With UNIT names only those units and the
# units directly above them are synthesized again, and only they and the
# units above them get new timing models. SYN_JOBS runs that many tool processes at once,
# SYN_TIMEOUT bounds each step in seconds, SYN_RTL points at another copy of
# rtl/, SYN_ABC picks the platform's abc script, SYN_FROM=repair or sta
# starts from the netlists of an earlier run and SYN_UNTIL=synth stops after
# synthesis. Fails when a step fails, a report is missing or unparsed, a
# memory over 4,096 bits is left or a repaired slack is negative.
set -euo pipefail

out=${1:?usage: synth.sh OUTDIR [UNIT...]}
shift

# abc can hang with an unset TERM or a long TMPDIR
export TMPDIR=/tmp
export TERM=${TERM:-dumb}

for tool in yosys openroad sta python3 /usr/bin/time timeout; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done
: "${FLOW_HOME:?synth: FLOW_HOME is not set}"

mkdir -p "$out"
exec python3 "$(dirname "${BASH_SOURCE[0]}")/synth.py" "$out" "$@"

#!/usr/bin/env bash
# =============================================================================
# run_models.sh : check the Murphi protocol models with rumur
# =============================================================================
set -u

HERE=$(cd "$(dirname "$0")" && pwd)
ROOT=$(cd "$HERE/../.." && pwd)
BUILD=$ROOT/build/${TOL_BUILD_PREFIX:+$TOL_BUILD_PREFIX/}protocol
LIMIT=300

# MODEL_THREADS caps the threads of the runs expected to pass (default: all)
THREADS=${MODEL_THREADS:-}

# tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "run_models: $tool not found (rumur is the Debian package rumur)" >&2
    exit 2
  fi
done
mkdir -p "$BUILD" || exit 2

passes=0
failures=0
skipped=0

# check NAME MODEL EXPECT [CONSTANT=VALUE ...]
# EXPECT is "pass", or the error text that the run's counterexample must show.
# Runs that expect a counterexample use one thread, so the trace is the
# shortest one and the same on every machine.
check() {
  local name=$1 model=$2 expect=$3
  shift 3
  # MODELS, a glob, picks the runs; the others are listed as skipped
  case $name in
    ${MODELS:-*}) ;;
    *)
      printf '%-34s %s\n' "$name" "skipped, not in MODELS=$MODELS"
      skipped=$((skipped + 1))
      return
      ;;
  esac
  local source=$BUILD/$name.m
  local threads=()
  [ -n "$THREADS" ] && threads=(--threads "$THREADS")
  [ "$expect" = pass ] || threads=(--threads 1)

  # model with its constants overridden
  cp "$HERE/$model" "$source"
  local setting key value
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $key *:" "$source"; then
      echo "$name: FAIL, no constant $key in $model"
      failures=$((failures + 1))
      return
    fi
    sed -i "s/^\(  $key *: *\)[^;]*;/\1$value;/" "$source"
  done

  # verifier
  if ! rumur "${threads[@]}" --output "$BUILD/$name.c" "$source" > "$BUILD/$name.gen.log" 2>&1; then
    echo "$name: FAIL, rumur, see $BUILD/$name.gen.log"
    failures=$((failures + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$BUILD/$name" "$BUILD/$name.c" -lpthread > "$BUILD/$name.cc.log" 2>&1; then
    echo "$name: FAIL, cc, see $BUILD/$name.cc.log"
    failures=$((failures + 1))
    return
  fi

  # run
  local start=$SECONDS rc
  timeout "$LIMIT" "$BUILD/$name" > "$BUILD/$name.log" 2>&1
  rc=$?
  local seconds=$((SECONDS - start))
  local states
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$BUILD/$name.log" | tail -1)
  local found
  found=$(grep -A2 'error trace for the error' "$BUILD/$name.log" | sed -n '3s/^[[:space:]]*//p')

  local verdict
  if [ "$rc" -eq 124 ]; then
    verdict="FAIL, time-out after $LIMIT s"
  elif [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q 'No error found' "$BUILD/$name.log"; then
      verdict=PASS
    else
      verdict="FAIL, $found"
    fi
  elif [ "$rc" -ne 0 ] && grep -qF "$expect" "$BUILD/$name.log"; then
    verdict="PASS, counterexample: $expect"
  else
    verdict="FAIL, expected \"$expect\", got \"${found:-no error}\""
  fi
  case $verdict in
    PASS*) passes=$((passes + 1)) ;;
    *) failures=$((failures + 1)) ;;
  esac
  printf '%-34s %10s states %5d s  %s\n' "$name" "${states:-?}" "$seconds" "$verdict"
}

# round-tag ordering, proposed rules, then each draft rule
check round_tag                  tol_round_tag.m pass
check round_tag_draft_first      tol_round_tag.m "good round lost"                  FIRST_HOLD=false
check round_tag_draft_pair       tol_round_tag.m "round holds samples of another"   ORDERED_PAIR=false
check round_tag_draft_resync     tol_round_tag.m "round holds samples of another"   RESYNC_FILL=false
check round_tag_draft_late       tol_round_tag.m "dropped without an erased round"  CANDIDATE_FIRST=false

# round-tag rules with a slower refill, where a resynchronization can be rate
# limited
check round_tag_rate_limited     tol_round_tag.m pass                               RATE=3
check round_tag_rate_limit_cover tol_round_tag.m "rate-limited resynchronization reached" RATE=3 COVER_RATE_LIMIT=true

# a clean restart whose first resynchronization attempt is refused, with the
# rule and with the draft rule of CONFIRM - 1 erased rounds
check round_tag_refused          tol_round_tag.m pass                               SHORT_BUCKET=true
check round_tag_draft_refused    tol_round_tag.m "round holds samples of another"   SHORT_BUCKET=true RESYNC_COUNT=false

# posterior pipeline, with bank conflicts and at full rate
check posterior_pipe             tol_posterior_pipe.m pass
check posterior_pipe_full_rate   tol_posterior_pipe.m pass                           CONFLICT=false
check posterior_pipe_pad_active  tol_posterior_pipe.m pass                           PAD_ACTIVE=true
check posterior_pipe_same_cycle  tol_posterior_pipe.m pass                           LANDED_NEXT=false
check posterior_pipe_no_idle     tol_posterior_pipe.m "message write buffer overflow" CONFLICT=false IDLE_RULE=0
check posterior_pipe_idle_after  tol_posterior_pipe.m "message write buffer overflow" CONFLICT=false IDLE_RULE=1
check posterior_pipe_no_through  tol_posterior_pipe.m "message write buffer overflow" CONFLICT=false WRITE_THROUGH=false

echo "models: $passes passed, $failures failed, $skipped skipped"
[ "$failures" -eq 0 ] && [ "$passes" -gt 0 ]

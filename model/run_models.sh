#!/usr/bin/env bash
# ============================================================================
# run_models.sh : build and run the Murphi protocol models
# ============================================================================
#
# Usage: model/run_models.sh [model ...]   (default: every model below)
# Exits non-zero unless every model explores its whole state space without
# an error, an invariant failure or a deadlock.

set -u

ROOT="$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)"
BUILD="${MODEL_BUILD_DIR:-$ROOT/build/model}"
LIMIT="${MODEL_TIME_LIMIT:-300}"
RUMUR="${RUMUR:-rumur}"
CC="${CC:-cc}"

MODELS=("$@")
if [ ${#MODELS[@]} -eq 0 ]; then
  MODELS=(mcc_protocol mcc_desc_pipe)
fi

# Tools
for tool in "$RUMUR" "$CC" timeout; do
  if ! command -v "$tool" > /dev/null 2>&1; then
    echo "MODEL FAILED: $tool not found"
    exit 1
  fi
done

mkdir -p "$BUILD"
failed=0

printf '%-16s %-8s %12s %12s %10s\n' model result states rules seconds

for name in "${MODELS[@]}"; do
  src="$ROOT/model/$name.m"
  log="$BUILD/$name.log"
  result=FAIL
  states=-
  rules=-

  if [ ! -f "$src" ]; then
    echo "MODEL FAILED: $src missing"
    failed=1
    continue
  fi

  # Generate and compile the checker
  if ! "$RUMUR" --quiet --colour off --deadlock-detection stuck \
         --output "$BUILD/$name.c" "$src" > "$log" 2>&1; then
    echo "MODEL FAILED: $name does not translate, see $log"
    failed=1
    continue
  fi
  if ! "$CC" -std=gnu11 -O2 -mcx16 -o "$BUILD/$name" "$BUILD/$name.c" -lpthread \
         >> "$log" 2>&1; then
    echo "MODEL FAILED: $name does not compile, see $log"
    failed=1
    continue
  fi

  # Run under the time limit
  start=$(date +%s.%N)
  timeout "$LIMIT" "$BUILD/$name" > "$log.run" 2>&1
  status=$?
  end=$(date +%s.%N)
  seconds=$(awk -v a="$start" -v b="$end" 'BEGIN { printf "%.1f", b - a }')

  summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$log.run" | tail -n 1)
  if [ -n "$summary" ]; then
    states=$(echo "$summary" | awk '{print $1}')
    rules=$(echo "$summary" | awk '{print $3}')
  fi

  # Pass needs exit 0, a clean status and a finished exploration
  if [ "$status" -eq 124 ]; then
    echo "MODEL FAILED: $name ran past ${LIMIT} s"
  elif [ "$status" -ne 0 ]; then
    echo "MODEL FAILED: $name exit status $status, see $log.run"
  elif ! grep -q 'No error found' "$log.run"; then
    echo "MODEL FAILED: $name reported an error, see $log.run"
  elif [ -z "$summary" ]; then
    echo "MODEL FAILED: $name printed no state count, see $log.run"
  else
    result=PASS
  fi
  [ "$result" = PASS ] || failed=1

  printf '%-16s %-8s %12s %12s %10s\n' "$name" "$result" "$states" "$rules" "$seconds"
done

exit $failed

#!/bin/bash
# ============================================================================
# model_run.sh : builds and runs one Murphi model check
# ============================================================================

# Usage: model_run.sh NAME MODEL OUTDIR SECONDS EXPECT [CONST=value ...]
# EXPECT is "pass", or the error message that the run must stop on.
set -u
name=$1
model=$2
out=$3
seconds=$4
expect=$5
shift 5

rumur=${RUMUR:-rumur}
cc=${MODEL_CC:-cc}
cflags=${MODEL_CFLAGS:--O2 -mcx16}
threads=${MODEL_THREADS:-2}

mkdir -p "$out"
src=$out/$name.m
log=$out/$name.log
result=$out/$name.result
cp "$model" "$src"

# Constant overrides
for setting in "$@"; do
  const=${setting%%=*}
  value=${setting#*=}
  if ! grep -Eq "^  $const +: " "$src"; then
    echo "FAIL unknown constant $const" > "$result"
    exit 1
  fi
  sed -E -i "s/^(  $const +: )[^;]*;/\1$value;/" "$src"
done

# Build
if ! "$rumur" --threads "$threads" --deadlock-detection off "$src" -o "$out/$name.c" > "$out/$name.gen" 2>&1; then
  echo "FAIL rumur could not generate the checker" > "$result"
  exit 1
fi
if ! $cc $cflags -o "$out/$name" "$out/$name.c" -lpthread >> "$out/$name.gen" 2>&1; then
  echo "FAIL the checker did not compile" > "$result"
  exit 1
fi

# Run, timing the checker alone in wall-clock and CPU seconds
TIMEFORMAT='%0R %0U %0S'
{ time timeout "$seconds" "$out/$name" > "$log" 2>&1; } 2> "$out/$name.time"
status=$?
read -r wall user system < "$out/$name.time"
took="$wall s wall, $(( user + system )) s CPU"
states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, .*/\1/p' "$log" | tail -1)

if [ $status -eq 124 ]; then
  echo "FAIL ran past its limit of $seconds s" > "$result"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ $status -eq 0 ] && grep -q "No error found" "$log"; then
    echo "PASS $took, ${states:-?} states" > "$result"
    exit 0
  fi
  message=$(grep -A3 'error trace for the error' "$log" | sed -n '2,$p' | grep -v '^[[:space:]]*$' | head -1 | sed 's/^[[:space:]]*//')
  echo "FAIL ${message:-no result} after $took" > "$result"
  exit 1
fi

# A run with a rule switch cleared must stop on its own counterexample
if [ $status -ne 0 ] && grep -A3 'error trace for the error' "$log" | grep -qF "$expect"; then
  echo "PASS $took, ${states:-?} states" > "$result"
  exit 0
fi
echo "FAIL expected \"$expect\"" > "$result"
exit 1

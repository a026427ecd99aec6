#!/usr/bin/env bash
# =============================================================================
# run_models.sh : build and run the Murphi protocol models
# =============================================================================
#
# Usage: model/run_models.sh [build folder] [run name pattern]
#
# Every run has an expected result. A run expected to pass must report no
# error. A run expected to fail must stop on the named assertion, so a model
# of a flawed design that passes counts as a failure of this script.

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${1:-$root/build/model}
pattern=${2:-}
threads=2
limit=300
mkdir -p "$out"

command -v rumur >/dev/null || { echo "FAIL: rumur not found"; exit 1; }
command -v cc >/dev/null || { echo "FAIL: cc not found"; exit 1; }

failures=0

# -----------------------------------------------------------------------------
# One run: name, model, expected, constant settings (NAME=VALUE ...)
# -----------------------------------------------------------------------------
# expected is "pass" or the text of the assertion or liveness property that
# must fail.
run() {
  local name=$1 model=$2 expected=$3
  shift 3
  if [ -n "$pattern" ] && [[ $name != $pattern ]]; then
    return
  fi
  local src=$out/$name.m
  cp "$root/model/$model.m" "$src"
  local setting key value
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    grep -q "^  $key *: " "$src" || { echo "FAIL $name: no constant $key"; failures=$((failures + 1)); return; }
    sed -i "s/^\(  $key *: \).*;/\1$value;/" "$src"
  done

  # One thread makes the search order, and so the counterexample, repeatable.
  local deadlock=off threads_run=$threads
  [ "$model" = mac_merge ] && deadlock=stuck
  [ "$expected" = pass ] || threads_run=1
  if ! rumur --threads $threads_run --deadlock-detection $deadlock --max-errors 1 \
       "$src" --output "$out/$name.c" >"$out/$name.rumur.log" 2>&1; then
    echo "FAIL $name: rumur did not generate the verifier"
    failures=$((failures + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    echo "FAIL $name: verifier did not compile"
    failures=$((failures + 1))
    return
  fi

  local start=$SECONDS rc
  timeout $limit "$out/$name" >"$out/$name.log" 2>&1
  rc=$?
  local elapsed=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1)

  if [ $rc -eq 124 ]; then
    echo "FAIL $name: time-out after ${limit}s"
    failures=$((failures + 1))
    return
  fi
  if ! grep -q "^Status:" "$out/$name.log" || [ -z "$states" ]; then
    echo "FAIL $name: no result in $out/$name.log (exit $rc)"
    failures=$((failures + 1))
    return
  fi

  if [ "$expected" = pass ]; then
    if [ $rc -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
      echo "ok   $name: no error, $states, ${elapsed}s"
    else
      echo "FAIL $name: $(grep -m1 -E 'failed|deadlock|liveness' "$out/$name.log" | sed 's/^\s*//'), $states"
      failures=$((failures + 1))
    fi
  else
    if [ $rc -ne 0 ] && grep -q "1 error(s) found" "$out/$name.log" &&
       grep -qF "$expected" "$out/$name.log"; then
      echo "ok   $name: failed as expected on \"$expected\", $states, ${elapsed}s"
    else
      echo "FAIL $name: expected failure \"$expected\" not found (exit $rc), $states"
      failures=$((failures + 1))
    fi
  fi
}

# The runs are one compound command, so bash reads them whole before the first
# one starts and an edit of this file cannot change a run in progress.
{

# -----------------------------------------------------------------------------
# MAC merge sublayer
# -----------------------------------------------------------------------------
run mac_merge mac_merge pass
run mac_merge_min_fragment mac_merge pass FIRST_UNITS=12 SECOND_UNITS=4 MIN_FRAGMENT=2 MAX_RESETS=0
run mac_merge_three_faults mac_merge pass MAX_FAULTS=3 MAX_RESETS=0
run mac_merge_verify_limit3 mac_merge pass VERIFY_LIMIT=3 WIRE_DEPTH=3 MAX_RESETS=0

# Receivers that rely on the SMD and counts alone must fail
run mac_merge_count_only_four_lost mac_merge "spliced frame delivered as good" \
  CRC_COVERS_FRAME=false MAX_RESETS=0 MAX_FAULTS=4
run mac_merge_count_only_reset mac_merge "spliced frame delivered as good" \
  CRC_COVERS_FRAME=false MAX_FAULTS=1

# Receive timeouts and closing must fail
run mac_merge_idle_timeout mac_merge "discard without a fault on the link" RX_IDLE_TIMEOUT=true
run mac_merge_open_reassembly mac_merge "receiver closes every reassembly" CHECK_RX_CLOSE=true

# -----------------------------------------------------------------------------
# FRER recovery pipeline
# -----------------------------------------------------------------------------
# Corrected pipeline, both algorithms
run frer_fixed_vector frer_recovery pass
run frer_fixed_match frer_recovery pass ALGORITHM=MATCH

# Larger sizes of the corrected pipeline
run frer_fixed_history4 frer_recovery pass HISTORY=4
run frer_fixed_two_ticks frer_recovery pass MAX_TICKS=2
run frer_fixed_skew3 frer_recovery pass MAX_SKEW=3

# Architecture pipeline, speculative forwarding of the admission stage
run frer_arch_spec_loss frer_recovery "sequence number lost" \
  PIPELINE=ARCH_SPECULATIVE CHECK_DUPLICATE=false CHECK_HISTORY=false MAX_TICKS=0
run frer_arch_spec_history frer_recovery "history write lost an update" \
  PIPELINE=ARCH_SPECULATIVE CHECK_DUPLICATE=false CHECK_LOSS=false MAX_TICKS=0

# Architecture pipeline, forwarding of committed writes only
run frer_arch_committed_duplicate frer_recovery "passed twice within the history" \
  PIPELINE=ARCH_COMMITTED CHECK_LOSS=false CHECK_HISTORY=false MAX_TICKS=0
run frer_arch_committed_history frer_recovery "history write lost an update" \
  PIPELINE=ARCH_COMMITTED CHECK_DUPLICATE=false CHECK_LOSS=false MAX_TICKS=0

# Corrected pipeline without the refund forward
run frer_fix_provisional_admission frer_recovery "provisional charge" \
  PIPELINE=FIX_PROVISIONAL
run frer_fix_provisional_recovery frer_recovery pass \
  PIPELINE=FIX_PROVISIONAL CHECK_ADMISSION=false

if [ $failures -ne 0 ]; then
  echo "$failures model run(s) did not give the expected result"
  exit 1
fi
echo "all model runs gave the expected result"
exit 0
}

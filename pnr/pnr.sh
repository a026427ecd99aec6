#!/usr/bin/env bash
# =============================================================================
# pnr.sh : every layout of pnr/units.txt, one at a time, then the report
# =============================================================================
# usage: pnr/pnr.sh [RUNS]
set -uo pipefail
cd "$(dirname "$0")/.."
runs=${1:-build/pnr}

status=0
while read -r unit build params; do
  case $unit in "" | "#"*) continue ;; esac
  args=(-b "$build" -o "$runs")
  for param in $params; do
    args+=(-p "$param")
  done
  echo "$unit $build $params: layout"
  if ! pnr/run.sh "${args[@]}" "$unit" > "$runs/$unit.$build.log" 2>&1; then
    echo "$unit $build: flow FAILED, see $runs/$unit.$build.log"
    status=1
  fi
done < pnr/units.txt

pnr/report.py "$runs" || status=1
exit $status

#!/usr/bin/env bash
# =============================================================================
# netlist_test.sh : reset from unknown state on every routed unit netlist
# =============================================================================
# usage: pnr/netlist_test.sh [RUNS]
set -uo pipefail
cd "$(dirname "$0")/.."
runs=${1:-build/pnr}

status=0
found=0
for netlist in "$runs"/*/results/asap7/*/*/6_final.v; do
  [ -f "$netlist" ] || continue
  found=1
  folder=${netlist%/results/*}
  if ! pnr/netlist_reset.py "$netlist" --work "$folder/netlist_reset"; then
    status=1
  fi
done
if [ $found -eq 0 ]; then
  echo "no routed netlist under $runs"
  exit 1
fi
exit $status

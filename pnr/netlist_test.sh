#!/usr/bin/env bash
# =============================================================================
# netlist_test.sh : reset from unknown state on unit netlists
# =============================================================================
# usage: pnr/netlist_test.sh [RUNS] [SYNTH]
# RUNS holds the layouts of make pnr (default build/pnr) and SYNTH the unit
# netlists of make synth-small (default build/syn/small).
set -uo pipefail
cd "$(dirname "$0")/.."
runs=${1:-build/pnr}
synth=${2:-build/syn/small}

status=0

# -----------------------------------------------------------------------------
# Synthesized units of the small build
# -----------------------------------------------------------------------------
# The RAM black boxes of synthesis run on the flop model of their wrapper.
found=0
for netlist in "$synth"/*/netlist.v; do
  [ -f "$netlist" ] || continue
  found=1
  folder=$(dirname "$netlist")
  unit=$(basename "$folder")
  models=(rtl/common/arn_ram_1rw.sv rtl/common/arn_ram_1r1w.sv rtl/common/arn_ram_2clk.sv)
  [ -s "$folder/ram_sim.v" ] && models+=("$folder/ram_sim.v")
  echo "== $unit, synthesized netlist of $synth"
  if ! pnr/netlist_reset.py "$netlist" --top "$unit" --models "${models[@]}" \
       --work "$folder/netlist_reset"; then
    status=1
  fi
done
if [ $found -eq 0 ]; then
  echo "no synthesized netlist under $synth (run make synth-small)"
  status=1
fi

# -----------------------------------------------------------------------------
# Routed units
# -----------------------------------------------------------------------------
found=0
for netlist in "$runs"/*/results/asap7/*/*/6_final.v; do
  [ -f "$netlist" ] || continue
  found=1
  folder=${netlist%/results/*}
  echo "== $(basename "$folder"), routed netlist"
  if ! pnr/netlist_reset.py "$netlist" --work "$folder/netlist_reset"; then
    status=1
  fi
done
if [ $found -eq 0 ]; then
  echo "no routed netlist under $runs (run make pnr)"
  status=1
fi

# -----------------------------------------------------------------------------
# Top-level test on a netlist of the whole switch
# -----------------------------------------------------------------------------
# No netlist of the whole switch is built, so this part cannot run and fails.
echo "top-level test on the switch netlist: not run, no netlist of arn_switch"
status=1

exit $status

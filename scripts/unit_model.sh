#!/usr/bin/env bash
# =============================================================================
# unit_model.sh : compile a Verilated unit model at two optimization levels
# =============================================================================
# usage: scripts/unit_model.sh MDIR PREFIX OPT -- VERILATOR...
# Runs Verilator without its build step, then compiles the model with the
# generated make file. OPT is the level of the design's code. Files that hold
# only testbench initial processes are compiled at -O0: they make up most of
# the C++ of a unit model, because Verilator inlines every task call of a
# test sequence, and they run once rather than every cycle. The run-time
# library is compiled at -O3 for every unit: every checker queries its
# assertion controls on every cycle, and its objects are the same for every
# unit, so the compiler cache builds them once.
set -euo pipefail
mdir=$1
prefix=$2
opt=$3
shift 3
[ "$1" = "--" ] && shift

"$@"

# -----------------------------------------------------------------------------
# Split the generated files by what they hold
# -----------------------------------------------------------------------------
classes=$mdir/${prefix}_classes.mk
list_classes() {
  env -u MAKEFLAGS -u MAKELEVEL make -s --no-print-directory -f - print <<EOF
include $classes
print:
	@echo \$($1)
EOF
}
read -r -a fast <<<"$(list_classes VM_CLASSES_FAST)"
read -r -a slow <<<"$(list_classes VM_CLASSES_SLOW)"

keep=()
for class in "${fast[@]}"; do
  names=$(grep -oE "^[A-Za-z].*\b${prefix}___024root___[A-Za-z0-9_]+\(${prefix}___024root\* vlSelf[^;]*\{$" \
            "$mdir/$class.cpp" 2>/dev/null | sed -E "s/.*${prefix}___024root___([A-Za-z0-9_]+)\(.*/\1/" || true)
  if [ -n "$names" ] && ! grep -qv '^eval_initial__TOP__Vtiming' <<<"$names"; then
    slow+=("$class")
  else
    keep+=("$class")
  fi
done

# A design compiled at -O0 puts both groups at the same level, so they are
# joined to build one precompiled header instead of two. One header took 5.7
# CPU seconds to build for the bm model. With this and without Verilator's
# gate pass, make unit-build-mac_rx took 91.7 against 198.6 CPU seconds,
# both without objects in the compiler cache.
if [ "$opt" = -O0 ]; then
  keep+=("${slow[@]}")
  slow=()
fi

# -----------------------------------------------------------------------------
# Compile
# -----------------------------------------------------------------------------
make -j 2 -C "$mdir" -f "$prefix.mk" \
  OPT_FAST="$opt" OPT_SLOW=-O0 OPT_GLOBAL=-O3 \
  VM_CLASSES_FAST="${keep[*]}" VM_CLASSES_SLOW="${slow[*]}"

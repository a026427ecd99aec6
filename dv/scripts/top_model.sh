#!/usr/bin/env bash
# =============================================================================
# top_model.sh : compile the top-level model with test classes at -O0
# =============================================================================
# usage: dv/scripts/top_model.sh MDIR PREFIX "PACKAGES" -- VERILATOR... -- MAKEARGS...
set -euo pipefail
mdir=$1
prefix=$2
packages=$3
shift 3
[ "$1" = "--" ] && shift

verilator=()
while [ $# -gt 0 ] && [ "$1" != "--" ]; do
  verilator+=("$1")
  shift
done
[ $# -gt 0 ] && shift
"${verilator[@]}"

# -----------------------------------------------------------------------------
# Class lists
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

# -----------------------------------------------------------------------------
# Move test classes out of the fast groups
# -----------------------------------------------------------------------------
# The classes of the test packages run a test's sequence once, while the
# design, BFMs, monitors and reference model run every cycle. Verilator joins
# them into the same groups, so their includes are moved into groups of their
# own, compiled with the slow path. Monitors in those packages sample a port
# every cycle, so they stay in the fast groups.
pattern="^#include \"${prefix}_($(tr ' ' '|' <<<"$packages"))__03a__03a"
monitor="_monitor__Vclpkg"
tests=()
for class in "${fast[@]}"; do
  group=$mdir/$class.cpp
  [[ $class == "${prefix}"_vm_classes_* ]] || continue
  while read -r line; do
    tests+=("$line")
  done < <(grep -E "$pattern" "$group" | grep -v "$monitor" || true)
  awk -v pattern="$pattern" -v monitor="$monitor" \
    '$0 !~ pattern || index($0, monitor)' "$group" >"$group.tmp"
  mv "$group.tmp" "$group"
done

parts=2
for ((part = 0; part < parts; part++)); do
  group=${prefix}_vm_tests_$part
  {
    echo "// Verilated -*- C++ -*-"
    for ((i = part; i < ${#tests[@]}; i += parts)); do
      echo "${tests[$i]}"
    done
  } >"$mdir/$group.cpp"
  slow+=("$group")
done
echo "top_model: ${#tests[@]} test class files compiled at -O0"

# -----------------------------------------------------------------------------
# Compile
# -----------------------------------------------------------------------------
make -C "$mdir" -f "$prefix.mk" "$@" \
  VM_CLASSES_FAST="${fast[*]}" VM_CLASSES_SLOW="${slow[*]}"

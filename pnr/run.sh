#!/usr/bin/env bash
# =============================================================================
# run.sh : one unit through the OpenROAD flow on ASAP7
# =============================================================================
# usage: pnr/run.sh [-b default|small|large] [-p NAME=VALUE] [-o DIR] unit [target...]
# The flow runs on a copy of the tree in DIR (default build/pnr), so the
# sources may change while it runs. The copy is renewed on every call, so a
# stopped run resumes with the flow's do- targets (do-5_2_route do-5_3_fillcell
# do-5_route do-5_route.sdc do-finish), which ignore file dates.
set -euo pipefail
tree=$(cd "$(dirname "$0")/.." && pwd)

build=default
params=()
out=$tree/build/pnr
while getopts "b:p:o:" option; do
  case $option in
    b) build=$OPTARG ;;
    p) params+=("$OPTARG") ;;
    o) out=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
unit=$1
shift
targets=("${@:-finish}")

case $build in
  default) defines="" ;;
  small)   defines="ARN_NUM_PORTS=4 ARN_BUFFER_BYTES=262144 ARN_NUM_STREAMS=256" ;;
  large)   defines="ARN_NUM_PORTS=12 ARN_BUFFER_BYTES=4194304 ARN_NUM_STREAMS=4096" ;;
  *)       echo "unknown build $build" >&2; exit 2 ;;
esac

variant=$build
for param in "${params[@]}"; do
  variant=${variant}_${param//[^A-Za-z0-9]/}
done

mkdir -p "$out"
work=$(cd "$out" && pwd)/$unit.$variant
mkdir -p "$work"
rm -rf "$work/tree"
mkdir -p "$work/tree"
(cd "$tree" && tar cf - rtl pnr include) | (cd "$work/tree" && tar xf -)
git -C "$tree" rev-parse --short HEAD > "$work/commit.txt" 2>/dev/null || true

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
export TMPDIR=/tmp
export ARN_TREE=$work/tree
export ARN_UNIT=$unit
export ARN_BUILD=$variant
export ARN_DEFINES=$defines
export ARN_PARAMS="${params[*]//=/ }"

make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$work/tree/pnr/config.mk" \
  WORK_HOME="$work" \
  NUM_CORES="${NUM_CORES:-4}" \
  "${targets[@]}"

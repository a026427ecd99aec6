#!/usr/bin/env bash
# =============================================================================
# breakdown.sh : cells, flops and arrays per module of one unit
# =============================================================================
# usage: syn/breakdown.sh [-b default|small|large] unit
set -euo pipefail
cd "$(dirname "$0")/.."

build=default
while getopts "b:" option; do
  case $option in
    b) build=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
unit=$1

case $build in
  default) defines="" ;;
  small)   defines="ARN_NUM_PORTS=4 ARN_BUFFER_BYTES=262144 ARN_NUM_STREAMS=256" ;;
  large)   defines="ARN_NUM_PORTS=12 ARN_BUFFER_BYTES=4194304 ARN_NUM_STREAMS=4096" ;;
  *)       echo "unknown build $build" >&2; exit 2 ;;
esac
params=""
case $unit in
  arn_port_mac | arn_egress_scheduler) params="PORT=0" ;;
esac

# The cell libraries are unpacked by syn/synth.sh.
lib_dir=build/syn/lib
if ! ls $lib_dir/*_SEQ_*.lib > /dev/null 2>&1; then
  echo "no cell libraries in $lib_dir (run syn/synth.sh first)" >&2
  exit 1
fi

out=build/syn/breakdown/$build/$unit
rm -rf "$out"
mkdir -p "$out"
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
ARN_UNIT=$unit ARN_OUT=$out ARN_LIB_DIR=$lib_dir ARN_DEFINES="$defines" ARN_PARAMS="$params" \
  timeout "${SYNTH_TIMEOUT:-7200}" yosys -q -l "$out/yosys.log" -c syn/breakdown.tcl > /dev/null
cat "$out/modules.txt"

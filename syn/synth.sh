#!/usr/bin/env bash
# =============================================================================
# synth.sh : synthesize and time each unit on ASAP7
# =============================================================================
# usage: syn/synth.sh [-b default|small|large] [-j JOBS] [unit ...]
set -euo pipefail
cd "$(dirname "$0")/.."

build=default
jobs=2
while getopts "b:j:" option; do
  case $option in
    b) build=$OPTARG ;;
    j) jobs=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

case $build in
  default) defines="" ;;
  small)   defines="ARN_NUM_PORTS=4 ARN_BUFFER_BYTES=262144 ARN_NUM_STREAMS=256" ;;
  large)   defines="ARN_NUM_PORTS=12 ARN_BUFFER_BYTES=4194304 ARN_NUM_STREAMS=4096" ;;
  *)       echo "unknown build $build" >&2; exit 2 ;;
esac

units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  # longest runs first
  units=(arn_buffer_manager arn_egress_scheduler arn_psfp arn_forward
         arn_port_mac arn_queue_manager arn_mgmt arn_egress_editor
         arn_frer arn_time_base)
fi

export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}
platform=$FLOW_HOME/platforms/asap7/lib/NLDM
top=build/syn/$build
lib_dir=build/syn/lib
timeout=${SYNTH_TIMEOUT:-7200}

# -----------------------------------------------------------------------------
# Slow corner RVT libraries, unpacked once
# -----------------------------------------------------------------------------
mkdir -p $lib_dir
for name in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
            SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  lib=$lib_dir/asap7sc7p5t_$name.lib
  if [ ! -s $lib ]; then
    if [ -f $platform/asap7sc7p5t_$name.lib.gz ]; then
      zcat $platform/asap7sc7p5t_$name.lib.gz > $lib
    else
      cp $platform/asap7sc7p5t_$name.lib $lib
    fi
  fi
done

# -----------------------------------------------------------------------------
# One unit: synthesis, then timing
# -----------------------------------------------------------------------------
run_unit() {
  local unit=$1
  local out=$top/$unit
  local params=""
  case $unit in
    arn_port_mac | arn_egress_scheduler) params="PORT=0" ;;
  esac
  rm -rf $out
  mkdir -p $out
  echo "$unit: synthesis"
  if ! ARN_UNIT=$unit ARN_OUT=$out ARN_LIB_DIR=$lib_dir ARN_PERIOD_PS=2222 \
       ARN_DEFINES="$defines" ARN_PARAMS="$params" \
       timeout $timeout yosys -q -l $out/yosys.log -c syn/synth.tcl > /dev/null; then
    echo "$unit: synthesis FAILED, see $out/yosys.log"
    echo "$unit synthesis-failed" > $out/summary.txt
    return 0
  fi
  echo "$unit: timing"
  if ! ARN_UNIT=$unit ARN_OUT=$out ARN_LIB_DIR=$lib_dir \
       timeout $timeout sta -no_init -no_splash -exit syn/sta.tcl > $out/sta.log 2>&1; then
    echo "$unit: timing FAILED, see $out/sta.log"
    echo "$unit timing-failed" > $out/summary.txt
    return 0
  fi
  cat $out/summary.txt
}
export -f run_unit
export top defines lib_dir timeout

printf '%s\n' "${units[@]}" | xargs -P "$jobs" -I{} bash -c 'run_unit {}'

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
{
  printf '%-22s %8s %8s %10s %10s %10s %10s\n' unit cells rams \
    core_reg core_io xgmii_reg xgmii_io
  for unit in "${units[@]}"; do
    cat $top/$unit/summary.txt
  done
} > $top/summary.txt
cat $top/summary.txt
! grep -q -- "-failed\|VIOLATED" $top/summary.txt

#!/usr/bin/env bash
# =============================================================================
# netlist_test.sh : gate-level tests of the small build
# =============================================================================
# usage: pnr/netlist_test.sh [RUNS] [SYNTH]
# RUNS holds the layouts of make pnr (default build/pnr) and SYNTH the unit
# netlists of make synth-small (default build/syn/small). NETLIST_TEST names
# the top-level test (default smoke), NETLIST_MEMORY_GB the memory limit of
# each run of the whole switch (default 12).
set -uo pipefail
cd "$(dirname "$0")/.."
runs=${1:-build/pnr}
synth=${2:-build/syn/small}
test_name=${NETLIST_TEST:-smoke}
jobs=${NETLIST_JOBS:-2}
memory_gb=${NETLIST_MEMORY_GB:-12}
export FLOW_HOME=${FLOW_HOME:-/opt/orfs/flow}

num_ports=4
defines=(ARN_NUM_PORTS=4 ARN_BUFFER_BYTES=262144 ARN_NUM_STREAMS=256)
units=(arn_port_mac arn_egress_scheduler arn_time_base arn_forward arn_psfp
       arn_buffer_manager arn_frer arn_queue_manager arn_egress_editor arn_mgmt)
work=build/netlist/small
variants=build/syn/small-ports
ram_rtl=(rtl/common/arn_ram_1rw.sv rtl/common/arn_ram_1r1w.sv rtl/common/arn_ram_2clk.sv
         rtl/common/arn_flop_array.sv)

status=0
results=()

record() {
  results+=("$(printf '%-44s %s' "$1" "$2")")
  [ "$2" = pass ] || status=1
}

elapsed() {
  echo $(($(date +%s) - $1))
}

# -----------------------------------------------------------------------------
# Port MAC netlists of ports 1 to 3
# -----------------------------------------------------------------------------
# The port MAC writes its PORT parameter into every transmit timestamp, and
# make synth-small maps only PORT=0, so the other ports are mapped here with
# the same script. They are not timed.
port_variant() {
  local port=$1
  local out=$variants/arn_port_mac.$port
  if [ -s "$out/netlist.v" ] && [ "$out/netlist.v" -nt "$synth/arn_port_mac/netlist.v" ]; then
    echo "arn_port_mac PORT=$port: up to date"
    return 0
  fi
  rm -rf "$out"
  mkdir -p "$out"
  echo "arn_port_mac PORT=$port: synthesis"
  ARN_UNIT=arn_port_mac ARN_OUT=$out ARN_LIB_DIR=build/syn/lib ARN_PERIOD_PS=2222 \
    ARN_DEFINES="${defines[*]}" ARN_PARAMS="PORT=$port" \
    timeout "${SYNTH_TIMEOUT:-7200}" yosys -q -l "$out/yosys.log" -c syn/synth.tcl > /dev/null
}
export -f port_variant
export variants synth
export defines_text="${defines[*]}"

flatten_netlist() {
  local folder=$1
  local name
  name=$(basename "$folder")
  local unit=${name%.*}
  if [ -s "$work/flat/$name.v" ] && [ "$work/flat/$name.v" -nt "$folder/netlist.v" ]; then
    return 0
  fi
  echo "$name: flattening"
  yosys -q -l "$work/flat/$name.log" -p "read_verilog $work/cells.v pnr/netlist_flops.v;
    read_verilog -lib $folder/ram_stubs.v; read_verilog $folder/netlist.v;
    hierarchy -check -top $unit; proc; flatten; opt_clean -purge;
    write_verilog -noattr $work/flat/$name.v" > /dev/null
}
export -f flatten_netlist
export work

build_top() {
  [ -s "$synth/arn_port_mac/netlist.v" ] || { echo "no $synth/arn_port_mac/netlist.v (run make synth-small)"; return 1; }
  [ -d build/syn/lib ] || { echo "no build/syn/lib (run make synth-small)"; return 1; }
  seq 1 $((num_ports - 1)) | xargs -P 2 -I{} bash -c 'defines=($defines_text); port_variant {}' || return 1

  # sources of the switch over unit netlists
  mkdir -p $work/flat
  python3 pnr/netlist_top.py --synth "$synth" --ports $variants --num-ports $num_ports \
    --out $work || return 1

  # The same netlists with every cell flattened into its function, for
  # Verilator, which took 207 CPU seconds on the 70,404 cell instances of the
  # port MAC alone, about half of it inlining them.
  python3 pnr/netlist_cells.py --out $work/cells.v || return 1
  local folders=("${units[@]/#/$synth/}")
  for ((port = 1; port < num_ports; port++)); do
    folders+=("$variants/arn_port_mac.$port")
  done
  printf '%s\n' "${folders[@]}" | xargs -P "$jobs" -I{} bash -c 'flatten_netlist {}' || return 1
  python3 pnr/netlist_top.py --synth "$synth" --ports $variants --num-ports $num_ports \
    --flat $work/flat --units units_flat.v --out $work || return 1
  local blackboxes=()
  for unit in "${units[@]}"; do
    blackboxes+=(--blackboxed-module "$unit")
  done
  yosys -q -p "read_slang --top arn_switch ${defines[*]/#/-D} ${blackboxes[*]} -F rtl/arn_switch.f;
               hierarchy -top arn_switch; select -module arn_switch;
               write_verilog -selected -noattr $work/ports.v" || return 1

  # RTL kept: packages, common wrappers and the switch level
  pnr/flist.sh rtl/arn_switch.f | grep -E '_pkg\.sv$|/rtl/common/|/rtl/top/' > $work/rtl.f
}

# -----------------------------------------------------------------------------
# Switch netlist: reset from unknown state in Icarus
# -----------------------------------------------------------------------------
# The switch runs under a memory limit. Icarus took more than 13 GB on it,
# and Verilator more than 7 GB on seven of its ten unit netlists, without
# finishing. A run stopped by the limit fails.
top_reset() {
  ulimit -v $((memory_gb * 1024 * 1024))
  local rtl=()
  mapfile -t rtl < <(grep -E '/arn_pkg\.sv$|/rtl/common/arn_(sync|reset_sync)\.sv$|/rtl/top/' $work/rtl.f)
  pnr/netlist_reset.py $work/units.v --top arn_switch --ports $work/ports.v \
    --define "${defines[@]}" --sources "${rtl[@]}" $work/shims.sv \
    --models "${ram_rtl[@]}" $work/ram_models.v \
    --work $work/reset
}

# -----------------------------------------------------------------------------
# Switch netlist: top-level test in Verilator
# -----------------------------------------------------------------------------
# The checkers bound into the units, and the latency probes and cover points,
# which read signals inside the units, are left out. Every flop and RAM word
# starts at a random value, as in the RTL models. The units are the
# flattened netlists, so the model holds no cell instances.
top_build() {
  ulimit -v $((memory_gb * 1024 * 1024))
  local model=$work/model
  local packages
  packages=$(grep -oE 'arn_tb_[a-z_]+_pkg' dv/tb/tb.f | grep -v -e arn_tb_env_pkg -e arn_tb_bfm_pkg | tr '\n' ' ')
  grep -qx dv/tb/arn_tb_probe_bind.sv dv/tb/tb.f && grep -qx dv/tb/arn_tb_cover.sv dv/tb/tb.f \
    || { echo "dv/tb/tb.f: probe binds or cover points not found"; return 1; }
  sed -e '\#^dv/tb/arn_tb_probe_bind\.sv$#d' -e 's#^dv/tb/arn_tb_cover\.sv$#pnr/netlist_cover.sv#' \
    dv/tb/tb.f > $work/tb.f
  mkdir -p $work/regs
  python3 dv/scripts/regs_header.py --header include/arn_regs.h --out $work/regs || return 1
  rm -rf "$model"
  dv/scripts/top_model.sh "$model" Varn_tb_top "$packages" -- \
    verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-initial unique --x-assign unique \
    -CFLAGS --param=sccvn-max-alias-queries-per-access=64 \
    -CFLAGS --param=dse-max-alias-queries-per-store=32 \
    -j "$jobs" --output-groups 16 --top-module arn_tb_top "${defines[@]/#/+define+}" \
    dv/tb/arn_tb.vlt -f $work/rtl.f $work/shims.sv $work/units_flat.v $work/ram_models.v \
    -f $work/tb.f +define+ARN_TB_REGS_TABLE +incdir+$work/regs --Mdir "$model" -o arn_tb \
    -- -j "$jobs" OPT_FAST=-O1 OPT_GLOBAL=-O3
}

top_test() {
  local out=$work/run/$test_name
  rm -rf "$out"
  mkdir -p "$out"
  $work/model/arn_tb +TEST="$test_name" +CASES=dv/tests/cases +OUTDIR="$out" > "$out/sim.log" 2>&1
  local rc=$?
  tail -n 5 "$out/sim.log"
  [ $rc -eq 0 ] || return 1
  [ "$(grep -v '^\s*$' "$out/sim.log" | grep -v '^- ' | tail -n 1 | tr -d '[:space:]')" = PASS ] || return 1
  python3 dv/scripts/check_pcap.py "$out"
}

start=$(date +%s)
if build_top; then
  record "switch netlist sources" pass
  start=$(date +%s)
  echo "== arn_switch over unit netlists, reset in Icarus"
  if (top_reset); then
    record "arn_switch netlist reset ($(elapsed $start) s)" pass
  else
    record "arn_switch netlist reset ($(elapsed $start) s)" fail
  fi
  start=$(date +%s)
  echo "== arn_switch over unit netlists, Verilator model"
  if (top_build); then
    record "arn_switch netlist model ($(elapsed $start) s)" pass
    start=$(date +%s)
    echo "== arn_switch over unit netlists, test $test_name"
    if top_test; then
      record "arn_switch netlist $test_name ($(elapsed $start) s)" pass
    else
      record "arn_switch netlist $test_name ($(elapsed $start) s)" fail
    fi
  else
    record "arn_switch netlist model ($(elapsed $start) s)" fail
    record "arn_switch netlist $test_name" "not run"
  fi
else
  record "switch netlist sources" fail
  record "arn_switch netlist reset" "not run"
  record "arn_switch netlist $test_name" "not run"
fi

# -----------------------------------------------------------------------------
# Unit netlists of the small build: reset from unknown state in Icarus
# -----------------------------------------------------------------------------
# The RAM black boxes of synthesis run on the flop model of their wrapper.
for unit in "${units[@]}"; do
  folder=$synth/$unit
  if [ ! -f "$folder/netlist.v" ]; then
    record "$unit netlist reset" "not run, no netlist"
    continue
  fi
  models=("${ram_rtl[@]}")
  [ -s "$folder/ram_sim.v" ] && models+=("$folder/ram_sim.v")
  echo "== $unit, synthesized netlist of $synth"
  start=$(date +%s)
  if pnr/netlist_reset.py "$folder/netlist.v" --top "$unit" --models "${models[@]}" \
     --work "$work/reset_$unit"; then
    record "$unit netlist reset ($(elapsed $start) s)" pass
  else
    record "$unit netlist reset ($(elapsed $start) s)" fail
  fi
done

# -----------------------------------------------------------------------------
# Routed units
# -----------------------------------------------------------------------------
found=0
for netlist in "$runs"/*/results/asap7/*/*/6_final.v; do
  [ -f "$netlist" ] || continue
  found=1
  folder=${netlist%/results/*}
  echo "== $(basename "$folder"), routed netlist"
  if pnr/netlist_reset.py "$netlist" --work "$folder/netlist_reset"; then
    record "$(basename "$folder") routed netlist reset" pass
  else
    record "$(basename "$folder") routed netlist reset" fail
  fi
done
if [ $found -eq 0 ]; then
  record "routed netlists under $runs" "not run, none found (make pnr)"
fi

echo
printf '%s\n' "${results[@]}"
exit $status

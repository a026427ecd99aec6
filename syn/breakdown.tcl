# =============================================================================
# breakdown.tcl : cells and flops of each module of one unit
# =============================================================================

set unit    $::env(ARN_UNIT)
set out     $::env(ARN_OUT)
set lib_dir $::env(ARN_LIB_DIR)

set slang_args [list --top $unit --keep-hierarchy \
  --blackboxed-module arn_ram_1rw \
  --blackboxed-module arn_ram_1r1w \
  --blackboxed-module arn_ram_2clk]
foreach define $::env(ARN_DEFINES) {
  lappend slang_args -D$define
}
foreach param $::env(ARN_PARAMS) {
  lappend slang_args -G $param
}

set lib_args {}
foreach lib [lsort [glob $lib_dir/*.lib]] {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}

# -----------------------------------------------------------------------------
# Read and map with the hierarchy kept
# -----------------------------------------------------------------------------
yosys read_slang {*}$slang_args -F rtl/arn_switch.f
source syn/ram_models.tcl
arn_ram_models $out

yosys hierarchy -check -top $unit
yosys synth -top $unit -noabc
yosys chformal -remove
yosys delete t:\$print
yosys dfflibmap -liberty [glob $lib_dir/*_SEQ_*.lib] {*}$dont_use_args
yosys opt
yosys setundef -zero
yosys abc {*}$lib_args {*}$dont_use_args
yosys opt_clean -purge

yosys tee -q -o $out/breakdown.txt stat {*}$lib_args

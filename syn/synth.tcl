# =============================================================================
# synth.tcl : map one unit to ASAP7 cells
# =============================================================================

set unit      $::env(ARN_UNIT)
set out       $::env(ARN_OUT)
set lib_dir   $::env(ARN_LIB_DIR)
set period_ps $::env(ARN_PERIOD_PS)

set slang_args [list --top $unit \
  --blackboxed-module arn_ram_1rw \
  --blackboxed-module arn_ram_1r1w \
  --blackboxed-module arn_ram_2clk]
# ARN_KEEP_HIERARCHY=1 keeps the modules apart, for a per-module cell count.
set keep_hierarchy [expr {[info exists ::env(ARN_KEEP_HIERARCHY)] && $::env(ARN_KEEP_HIERARCHY)}]
if {$keep_hierarchy} {
  lappend slang_args --best-effort-hierarchy
}
foreach define $::env(ARN_DEFINES) {
  lappend slang_args -D$define
}
foreach param $::env(ARN_PARAMS) {
  lappend slang_args -G $param
}

set cell_libs [lsort [glob $lib_dir/*.lib]]
set seq_lib   [glob $lib_dir/*_SEQ_*.lib]

set lib_args {}
foreach lib $cell_libs {
  lappend lib_args -liberty $lib
}

# The platform leaves these out of every flow step.
set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}

# -----------------------------------------------------------------------------
# Read
# -----------------------------------------------------------------------------
yosys read_slang {*}$slang_args -F rtl/arn_switch.f

# -----------------------------------------------------------------------------
# RAM black boxes
# -----------------------------------------------------------------------------
# Every RAM becomes a macro later, so each size gets its own black box cell,
# and ram.lib times its pins as a register.
source syn/ram_models.tcl
arn_ram_models $out

# -----------------------------------------------------------------------------
# Arrays left in flops
# -----------------------------------------------------------------------------
yosys memory_collect
set dump [yosys tee -q -s result.string dump t:\$mem_v2]
set memory_file [open $out/memories.txt w]
foreach line [split $dump "\n"] {
  if {[regexp {parameter \\MEMID "\\*(\S+)"} $line -> memory]} {
    continue
  }
  if {[regexp {parameter \\(WIDTH|SIZE) (\S+)} $line -> key value]} {
    set memory_$key [ram_param_value $value]
  }
  if {[regexp {^\s*end} $line]} {
    set bits [expr {$memory_WIDTH * $memory_SIZE}]
    puts $memory_file [format "%-60s %5d x %-6d %7d" $memory $memory_WIDTH $memory_SIZE $bits]
  }
}
close $memory_file

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
# No abc here and no full-adder extraction, as in the layout flow, so the
# adders reach the cell mapping below as plain logic.
set flatten_args [list -flatten]
if {$keep_hierarchy} {
  set flatten_args {}
}
yosys hierarchy -check -top $unit
yosys synth -top $unit {*}$flatten_args -noabc
yosys chformal -remove
yosys delete t:\$print
yosys rename -wire t:\$_*DFF*
yosys opt -purge

# -----------------------------------------------------------------------------
# Cell mapping
# -----------------------------------------------------------------------------
yosys dfflibmap -liberty $seq_lib {*}$dont_use_args
yosys opt
yosys setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# The flow's speed script takes hours on the shared machine for the
# forwarding unit (79,000 gates into abc), so larger units take the
# single-pass abc script, whose paths come out slower.
set speed_limit 80000
if {[info exists ::env(ARN_ABC_SPEED_LIMIT)]} {
  set speed_limit $::env(ARN_ABC_SPEED_LIMIT)
}
set cell_count 0
regexp {([0-9]+)} [yosys tee -q -s result.string select -count t:*] -> cell_count
set abc_script {}
if {$cell_count <= $speed_limit} {
  set abc_script [list -script $::env(FLOW_HOME)/scripts/abc_speed.script]
}
set abc_file [open $out/abc_script.txt w]
puts $abc_file "$cell_count cells, script [expr {$abc_script eq {} ? {abc default} : {abc_speed}}]"
close $abc_file

yosys abc {*}$abc_script {*}$lib_args {*}$dont_use_args \
  -constr $out/abc.constr -D $period_ps

yosys splitnets
yosys opt_clean -purge
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys insbuf -buf BUFx2_ASAP7_75t_R A Y

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------
yosys tee -q -o $out/check.txt check
yosys tee -q -o $out/stat.txt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v

# source file of every register and RAM, to name paths in RTL terms
set dump [yosys tee -q -s result.string dump t:*DFF* t:arn_ram_*]
set map_file [open $out/registers.txt w]
set source ""
foreach line [split $dump "\n"] {
  if {[regexp {attribute \\src "([^":]+)} $line -> source]} {
    continue
  }
  if {[regexp {^\s*cell \\?(\S+) \\?(\S+)} $line -> type name]} {
    puts $map_file "$name [file rootname [file tail $source]]"
    set source ""
  }
}
close $map_file

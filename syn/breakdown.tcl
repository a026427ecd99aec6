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
yosys synth -top $unit -noabc -run begin:fine

# arrays that Yosys infers, before they are mapped to flops
set arrays [dict create]
set module ""
foreach line [split [yosys tee -q -s result.string dump -m t:\$mem_v2] "\n"] {
  if {[regexp {^\s*module \\?(\S+)} $line -> module]} {
    continue
  }
  if {[regexp {parameter \\(WIDTH|SIZE) (\S+)} $line -> key value]} {
    set memory_$key [ram_param_value $value]
  }
  if {[regexp {^\s*cell } $line]} {
    set memory_WIDTH 0
    set memory_SIZE 0
  }
  if {[regexp {^\s*end$} $line] && [info exists memory_WIDTH] && $memory_WIDTH > 0} {
    dict lappend arrays $module "${memory_WIDTH}x${memory_SIZE}"
    set memory_WIDTH 0
  }
}

yosys synth -top $unit -noabc -run fine:
yosys chformal -remove
yosys delete t:\$print
yosys dfflibmap -liberty [glob $lib_dir/*_SEQ_*.lib] {*}$dont_use_args
yosys opt
yosys setundef -zero
yosys abc {*}$lib_args {*}$dont_use_args
yosys opt_clean -purge

set stat [yosys tee -q -o $out/breakdown.txt -s result.string stat {*}$lib_args]

# -----------------------------------------------------------------------------
# Cells, flops and arrays of each module, times its instances
# -----------------------------------------------------------------------------
# Local counts of the stat report, where a submodule instance is no cell.
set cells [dict create]
set flops [dict create]
set children [dict create]
set module ""
set section ""
foreach line [split $stat "\n"] {
  if {[regexp {^=== (.+) ===} $line -> name]} {
    set module [expr {$name eq "design hierarchy" ? "" : $name}]
    set section ""
    continue
  }
  if {$module eq ""} {
    continue
  }
  if {[regexp {^\s*([0-9]+)\s+\S+\s+cells$} $line -> count]} {
    dict set cells $module $count
    dict set flops $module 0
    set section cells
  } elseif {[regexp {^\s*[0-9]+\s+\S+\s+submodules$} $line]} {
    set section submodules
  } elseif {[regexp {^\s*([0-9]+)\s+\S+\s+(\S+)$} $line -> count type] && $section ne ""} {
    if {$section eq "cells" && [string match -nocase *DFF* $type]} {
      dict incr flops $module $count
    } elseif {$section eq "submodules"} {
      dict lappend children $module $type $count
    }
  }
}

set instances [dict create $unit 1]
set order [list $unit]
for {set index 0} {$index < [llength $order]} {incr index} {
  set parent [lindex $order $index]
  if {![dict exists $children $parent]} {
    continue
  }
  foreach {child count} [dict get $children $parent] {
    if {![dict exists $instances $child]} {
      lappend order $child
      dict set instances $child 0
    }
    dict incr instances $child [expr {$count * [dict get $instances $parent]}]
  }
}

set table [open $out/modules.txt w]
puts $table [format "%-72s %9s %8s %8s  %s" module instances cells flops arrays]
set total_cells 0
set total_flops 0
foreach module $order {
  if {![dict exists $cells $module]} {
    continue
  }
  set copies [dict get $instances $module]
  set module_cells [expr {$copies * [dict get $cells $module]}]
  set module_flops [expr {$copies * [dict get $flops $module]}]
  incr total_cells $module_cells
  incr total_flops $module_flops
  set module_arrays -
  if {[dict exists $arrays $module]} {
    set module_arrays [join [dict get $arrays $module] " "]
  }
  puts $table [format "%-72s %9d %8d %8d  %s" $module $copies $module_cells $module_flops $module_arrays]
}
puts $table [format "%-72s %9s %8d %8d" all "" $total_cells $total_flops]
close $table

# =============================================================================
# sta.tcl : slow corner timing of one synthesized unit
# =============================================================================

set unit $::env(ARN_UNIT)
set out  $::env(ARN_OUT)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
foreach lib [lsort [glob $::env(ARN_LIB_DIR)/*.lib]] {
  read_liberty $lib
}
set ram_cells [dict create]
set ram_file [open $out/rams.txt]
while {[gets $ram_file line] >= 0} {
  dict set ram_cells [lindex $line 0] [lindex $line 1]
}
close $ram_file
set ram_count [dict size $ram_cells]
if {$ram_count > 0} {
  read_liberty $out/ram.lib
}
read_verilog $out/netlist.v
link_design $unit
read_sdc syn/constraints.sdc

# Recovery and removal wait for the buffered reset tree, as the data paths
# from the reset ports do.
set sta_recovery_removal_checks_enabled 0

# -----------------------------------------------------------------------------
# Names in RTL terms
# -----------------------------------------------------------------------------
# A register without a source attribute takes the module that holds most
# registers of its instance.
proc instance_of {cell} {
  regsub {\$.*$} $cell "" signal
  set dot [string last . $signal]
  return [string range $signal 0 [expr {$dot - 1}]]
}

set register_module [dict create]
set instance_votes [dict create]
set map_file [open $out/registers.txt]
while {[gets $map_file line] >= 0} {
  set cell   [lindex [split $line] 0]
  set module [lindex [split $line] 1]
  if {$module ne ""} {
    dict set register_module $cell $module
    dict incr instance_votes [list [instance_of $cell] $module]
  }
}
close $map_file

set instance_module [dict create]
set instance_count  [dict create]
dict for {key votes} $instance_votes {
  set instance [lindex $key 0]
  set module   [lindex $key end]
  if {![dict exists $instance_count $instance] || [dict get $instance_count $instance] < $votes} {
    dict set instance_module $instance $module
    dict set instance_count $instance $votes
  }
}

# module and signal of a path start or end, bit indices dropped
proc rtl_name {pin} {
  global unit register_module instance_module ram_cells
  set name [string map {\\ ""} [get_full_name $pin]]
  if {[string first / $name] < 0} {
    regsub {(\[[0-9]+\])+$} $name "" signal
    return [list $unit $signal port]
  }
  set cell [file dirname $name]
  set module ?
  if {[dict exists $register_module $cell]} {
    set module [dict get $register_module $cell]
  } elseif {[dict exists $instance_module [instance_of $cell]]} {
    set module [dict get $instance_module [instance_of $cell]]
  }
  if {[dict exists $ram_cells $cell]} {
    regsub {(\[[0-9]+\])+$} [file tail $name] "" port
    regsub -all {\[[0-9]+\]} $cell {[*]} cell
    return [list $module "$cell.$port" ram]
  }
  regsub {\$.*$} $cell "" signal
  regsub {(\[[0-9]+\])+$} $signal "" signal
  regsub -all {\[[0-9]+\]} $signal {[*]} signal
  return [list $module $signal register]
}

# -----------------------------------------------------------------------------
# Worst paths per clock
# -----------------------------------------------------------------------------
# Register paths start at a flop or RAM clock pin and end at a flop or RAM
# input. Every other path starts or ends at a unit port.
set ram_pins [get_pins -quiet -of_objects [get_cells -quiet -filter {ref_name =~ arn_ram_*} *]]
set ram_clock_pins {}
set ram_input_pins {}
foreach pin $ram_pins {
  if {[get_property $pin direction] ne "input"} {
    continue
  }
  if {[lsearch -exact {clk wr_clk rd_clk} [get_property $pin name]] >= 0} {
    lappend ram_clock_pins $pin
  } else {
    lappend ram_input_pins $pin
  }
}
set register_starts [concat [all_registers -clock_pins] $ram_clock_pins]
set register_ends   [concat [all_registers -data_pins] $ram_input_pins]

set path_limit 2000
set records {}
foreach {class from_to} [list \
  reg [list -from $register_starts -to $register_ends] \
  io  [list -from [all_inputs -no_clocks]] \
  io  [list -from $register_starts -to [all_outputs]]] {
  foreach path_end [find_timing_paths -path_delay max -sort_by_slack \
    -group_path_count $path_limit -endpoint_path_count 1 {*}$from_to] {
    set clock [get_full_name [get_property $path_end endpoint_clock]]
    lappend records [list [get_property $path_end slack] $clock $class \
      {*}[lrange [rtl_name [get_property $path_end startpoint]] 0 1] \
      {*}[lrange [rtl_name [get_property $path_end endpoint]] 0 1]]
  }
}

set worst [dict create]
set pairs [dict create]
set failing [dict create]
foreach record [lsort -real -index 0 $records] {
  lassign $record slack clock class start_module start_signal end_module end_signal
  if {![dict exists $worst $clock,$class]} {
    dict set worst $clock,$class $slack
  }
  if {$slack < 0} {
    dict incr failing $clock,$class
  }

  # one line per start and end signal
  set key [list $clock $class $start_module $start_signal $end_module $end_signal]
  if {![dict exists $pairs $key]} {
    dict set pairs $key [list $slack 0 0]
  }
  lassign [dict get $pairs $key] first count fails
  dict set pairs $key [list $first [expr {$count + 1}] [expr {$fails + ($slack < 0)}]]
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
set paths_file [open $out/paths.txt w]
puts $paths_file [format "%-9s %-3s %8s %5s %5s  %s" clock cls slack ends fail "start -> end"]
foreach clock {core_clk xgmii_clk} {
  foreach class {reg io} {
    set shown 0
    dict for {key value} $pairs {
      lassign $key key_clock key_class start_module start_signal end_module end_signal
      if {$key_clock ne $clock || $key_class ne $class || $shown >= 15} {
        continue
      }
      lassign $value slack count fails
      puts $paths_file [format "%-9s %-3s %8.0f %5d %5d  %s %s -> %s %s" $clock $class \
        $slack $count $fails $start_module $start_signal $end_module $end_signal]
      incr shown
    }
  }
}
close $paths_file

set cells ?
regexp -line {^\s*([0-9]+)\s.*\mcells$} [read [open $out/stat.txt]] -> cells

set columns {}
set status met
foreach clock {core_clk xgmii_clk} {
  foreach class {reg io} {
    if {[dict exists $worst $clock,$class]} {
      set slack [dict get $worst $clock,$class]
      set count 0
      if {[dict exists $failing $clock,$class]} {
        set count [dict get $failing $clock,$class]
        set status VIOLATED
      }
      lappend columns [format "%.0f/%d" $slack $count]
    } else {
      lappend columns -
    }
  }
}
set summary [open $out/summary.txt w]
puts $summary [format "%-22s %8s %8s %10s %10s %10s %10s %s" $unit $cells $ram_count \
  {*}$columns $status]
close $summary

report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} \
  -digits 0 -from $register_starts -to $register_ends > $out/worst_register_paths.txt
report_checks -path_delay max -group_path_count 3 -fields {slew cap fanout} \
  -digits 0 > $out/worst_paths.txt
report_tns -digits 0 > $out/tns.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $out/design_rules.txt

# -----------------------------------------------------------------------------
# Clock crossings
# -----------------------------------------------------------------------------
# Every path between the clocks must be held by the max delay of the
# constraints. A direction without such a path, or a crossing timed by the
# clock relation instead, stops the run, because the exception would then
# have matched nothing.
if {[llength [get_clocks -quiet xgmii_clk]] > 0} {
  set crossing_file [open $out/crossings.txt w]
  puts $crossing_file [format "%-9s %-9s %8s %5s %5s  %s" from to slack ends fail "start -> end"]
  foreach {launch capture} {core_clk xgmii_clk xgmii_clk core_clk} {
    set crossings [dict create]
    set path_ends [find_timing_paths -path_delay max -sort_by_slack \
      -group_path_count 100000 -endpoint_path_count 1 \
      -from [get_clocks $launch] -to [get_clocks $capture]]
    if {[llength $path_ends] == 0} {
      close $crossing_file
      error "no timed path from $launch to $capture"
    }
    foreach path_end $path_ends {
      if {![$path_end is_path_delay]} {
        close $crossing_file
        error "[get_full_name [get_property $path_end endpoint]]: crossing without max delay"
      }
      set slack [get_property $path_end slack]
      set key [list {*}[lrange [rtl_name [get_property $path_end startpoint]] 0 1] \
        {*}[lrange [rtl_name [get_property $path_end endpoint]] 0 1]]
      if {![dict exists $crossings $key]} {
        dict set crossings $key [list $slack 0 0]
      }
      lassign [dict get $crossings $key] first count fails
      dict set crossings $key [list $first [expr {$count + 1}] [expr {$fails + ($slack < 0)}]]
    }
    dict for {key value} $crossings {
      lassign $value slack count fails
      puts $crossing_file [format "%-9s %-9s %8.0f %5d %5d  %s %s -> %s %s" $launch $capture \
        $slack $count $fails {*}$key]
    }
    puts "crossings $launch -> $capture: [llength $path_ends] ends,\
      worst slack [format %.0f [get_property [lindex $path_ends 0] slack]] ps"
  }
  close $crossing_file
}

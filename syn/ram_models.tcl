# =============================================================================
# ram_models.tcl : RAM black boxes and their timing models
# =============================================================================

# Macro figures at the slow corner, in ps. They are above the platform's
# fakeram models (218 ps and 50 ps) to leave room for a real compiled macro.
set ram_clk_to_q_ps 300
set ram_setup_ps    100
set ram_hold_ps     0

# port name, direction, width parameter and clock of each wrapper
set ram_ports(arn_ram_1rw) {
  {clk     input  1     -}
  {en      input  1     clk}
  {we      input  1     clk}
  {addr    input  AW    clk}
  {wdata   input  WIDTH clk}
  {rdata   output WIDTH clk}
}
set ram_ports(arn_ram_1r1w) {
  {clk     input  1     -}
  {rd_en   input  1     clk}
  {rd_addr input  AW    clk}
  {rd_data output WIDTH clk}
  {wr_en   input  1     clk}
  {wr_addr input  AW    clk}
  {wr_data input  WIDTH clk}
}
set ram_ports(arn_ram_2clk) {
  {wr_clk  input  1     -}
  {wr_en   input  1     wr_clk}
  {wr_addr input  AW    wr_clk}
  {wr_data input  WIDTH wr_clk}
  {rd_clk  input  1     -}
  {rd_en   input  1     rd_clk}
  {rd_addr input  AW    rd_clk}
  {rd_data output WIDTH rd_clk}
}

# ---------------------------------------------------------------------------
# Parameter value from a dump line
# ---------------------------------------------------------------------------
proc ram_param_value {text} {
  if {[regexp {^[0-9]+'([01]+)$} $text -> bits]} {
    set value 0
    foreach bit [split $bits ""] {
      set value [expr {$value * 2 + $bit}]
    }
    return $value
  }
  return $text
}

# ---------------------------------------------------------------------------
# Liberty text of one pin or bus
# ---------------------------------------------------------------------------
proc ram_lib_pin {name direction width clock} {
  global ram_clk_to_q_ps ram_setup_ps ram_hold_ps
  set text ""
  if {$width == 1} {
    append text "    pin ($name) \{\n"
  } else {
    append text "    bus ($name) \{\n"
    append text "      bus_type : bus_$width;\n"
  }
  append text "      direction : $direction;\n"
  if {$clock eq "-"} {
    append text "      clock : true;\n"
    append text "      capacitance : 2.0;\n"
  } elseif {$direction eq "input"} {
    append text "      capacitance : 1.0;\n"
    foreach {type value} [list setup_rising $ram_setup_ps hold_rising $ram_hold_ps] {
      append text "      timing () \{\n"
      append text "        related_pin : \"$clock\";\n"
      append text "        timing_type : $type;\n"
      append text "        rise_constraint (scalar) { values (\"$value\"); }\n"
      append text "        fall_constraint (scalar) { values (\"$value\"); }\n"
      append text "      \}\n"
    }
  } else {
    append text "      max_capacitance : 100.0;\n"
    append text "      timing () \{\n"
    append text "        related_pin : \"$clock\";\n"
    append text "        timing_type : rising_edge;\n"
    append text "        cell_rise (scalar) { values (\"$ram_clk_to_q_ps\"); }\n"
    append text "        cell_fall (scalar) { values (\"$ram_clk_to_q_ps\"); }\n"
    append text "        rise_transition (scalar) { values (\"20\"); }\n"
    append text "        fall_transition (scalar) { values (\"20\"); }\n"
    append text "      \}\n"
  }
  append text "    \}\n"
  return $text
}

# ---------------------------------------------------------------------------
# One black box per RAM size
# ---------------------------------------------------------------------------
# Writes ram_stubs.v, ram.lib, ram_sim.v and rams.txt into the output folder
# and gives every RAM cell the type of its size. ram_sim.v binds each size to
# the flop model of its wrapper, for netlist simulation.
proc arn_ram_models {out} {
  global ram_ports

  set dump [yosys tee -q -s result.string dump t:arn_ram_1rw t:arn_ram_1r1w t:arn_ram_2clk]

  # size of every RAM instance
  set sizes [dict create]
  set names [dict create]
  set instances {}
  set type ""
  foreach line [split $dump "\n"] {
    if {[regexp {^\s*cell \\(\S+) \\(\S+)} $line -> type name]} {
      set params [dict create]
    } elseif {$type ne "" && [regexp {^\s*parameter \\(\S+) (\S+)} $line -> key value]} {
      dict set params $key [ram_param_value $value]
    } elseif {$type ne "" && [regexp {^\s*end} $line]} {
      set width [dict get $params WIDTH]
      set depth [dict get $params DEPTH]
      set aw    [dict get $params AW]
      set model "${type}_${width}x${depth}"
      dict set sizes $model [list $type $width $depth $aw]
      dict set names $model [dict keys $params]
      lappend instances [list $name $model [expr {$width * $depth}]]
      set type ""
    }
  }

  set list_file [open $out/rams.txt w]
  foreach instance [lsort -index 0 $instances] {
    puts $list_file [format "%-60s %-28s %9d" {*}$instance]
  }
  close $list_file

  set stub_file [open $out/ram_stubs.v w]
  set sim_file  [open $out/ram_sim.v w]
  set lib_file  [open $out/ram.lib w]
  puts $lib_file "library (arn_ram_models) \{"
  puts $lib_file "  delay_model : table_lookup;"
  puts $lib_file "  time_unit : \"1ps\";"
  puts $lib_file "  voltage_unit : \"1V\";"
  puts $lib_file "  current_unit : \"1mA\";"
  puts $lib_file "  pulling_resistance_unit : \"1kohm\";"
  puts $lib_file "  leakage_power_unit : \"1nW\";"
  puts $lib_file "  capacitive_load_unit (1, ff);"
  puts $lib_file "  nom_process : 1;"
  puts $lib_file "  nom_temperature : 100;"
  puts $lib_file "  nom_voltage : 0.63;"
  foreach threshold {input_threshold_pct_rise input_threshold_pct_fall \
                     output_threshold_pct_rise output_threshold_pct_fall} {
    puts $lib_file "  $threshold : 50;"
  }
  foreach threshold {slew_lower_threshold_pct_rise slew_lower_threshold_pct_fall} {
    puts $lib_file "  $threshold : 10;"
  }
  foreach threshold {slew_upper_threshold_pct_rise slew_upper_threshold_pct_fall} {
    puts $lib_file "  $threshold : 90;"
  }

  # bus types
  set widths {}
  dict for {model size} $sizes {
    lassign $size type width depth aw
    lappend widths $width $aw
  }
  foreach width [lsort -integer -unique $widths] {
    if {$width > 1} {
      puts $lib_file "  type (bus_$width) \{"
      puts $lib_file "    base_type : array;"
      puts $lib_file "    data_type : bit;"
      puts $lib_file "    bit_width : $width;"
      puts $lib_file "    bit_from : [expr {$width - 1}];"
      puts $lib_file "    bit_to : 0;"
      puts $lib_file "    downto : true;"
      puts $lib_file "  \}"
    }
  }

  dict for {model size} $sizes {
    lassign $size type width depth aw
    set widths [dict create 1 1 AW $aw WIDTH $width]

    # stub
    set ports {}
    foreach port $ram_ports($type) {
      lassign $port name direction key clock
      set bits [dict get $widths $key]
      if {$bits == 1} {
        lappend ports "  $direction $name"
      } else {
        lappend ports "  $direction \[[expr {$bits - 1}]:0\] $name"
      }
    }
    puts $stub_file "(* blackbox *)"
    puts $stub_file "module $model ("
    puts $stub_file [join $ports ",\n"]
    puts $stub_file ");"
    puts $stub_file "endmodule\n"

    # simulation model
    set connections {}
    foreach port $ram_ports($type) {
      set name [lindex $port 0]
      lappend connections "    .$name ($name)"
    }
    puts $sim_file "module $model ("
    puts $sim_file [join $ports ",\n"]
    puts $sim_file ");"
    puts $sim_file "  $type #(.WIDTH($width), .DEPTH($depth), .AW($aw)) u_ram ("
    puts $sim_file [join $connections ",\n"]
    puts $sim_file "  );"
    puts $sim_file "endmodule\n"

    # timing model
    puts $lib_file "  cell ($model) \{"
    puts $lib_file "    area : [expr {$width * $depth / 8.0}];"
    puts $lib_file "    dont_use : true;"
    puts $lib_file "    dont_touch : true;"
    foreach port $ram_ports($type) {
      lassign $port name direction key clock
      puts -nonewline $lib_file [ram_lib_pin $name $direction [dict get $widths $key] $clock]
    }
    puts $lib_file "  \}"
  }
  puts $lib_file "\}"
  close $lib_file
  close $stub_file
  close $sim_file

  yosys read_verilog -lib $out/ram_stubs.v

  dict for {model size} $sizes {
    lassign $size type width depth aw
    set cells "t:$type r:WIDTH=$width %i r:DEPTH=$depth %i r:AW=$aw %i"
    yosys select -assert-min 1 {*}$cells
    yosys chtype -set $model {*}$cells
    # Derived parameters of the wrapper, such as USE_MACROS, go as well,
    # because the black box declares none.
    set unset_args {}
    foreach key [dict get $names $model] {
      lappend unset_args -unset $key
    }
    yosys setparam {*}$unset_args t:$model
  }
}

# =============================================================================
# constraints.sdc : unit clocks, port budgets and exceptions
# =============================================================================

# Times are in ps, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period  2222
set xgmii_period 6400

create_clock -name core_clk -period $core_period [get_ports core_clk]

set clock_ports [get_ports core_clk]
if {[llength [get_ports -quiet xgmii_clk]] > 0} {
  create_clock -name xgmii_clk -period $xgmii_period [get_ports xgmii_clk]
  set clock_ports [get_ports {core_clk xgmii_clk}]

  # The clocks are unrelated. Every path between them is bounded by one core
  # period of data path and has no hold check. The bound keeps the bits of a
  # Gray pointer within one period of the receiving clock, and a
  # configuration value or progress snapshot shorter than the synchronized
  # handshake that guards it. Asynchronous clock groups would cut these
  # paths ahead of any exception, so none are set. FIFO storage is
  # a RAM black box with no arc from write to read, so its read is not
  # timed here.
  foreach {launch capture} {core_clk xgmii_clk xgmii_clk core_clk} {
    set_max_delay -ignore_clock_latency \
      -from [get_clocks $launch] -to [get_clocks $capture] $core_period
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# -----------------------------------------------------------------------------
# Ports
# -----------------------------------------------------------------------------
# A unit port is budgeted 30% of the period on the far side, so a path that
# has logic in two units is only fully timed at the top level.
set port_share 0.3

set reset_ports [get_ports -quiet *rst_n]
set data_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact {core_clk xgmii_clk} $name] < 0} {
    lappend data_inputs $port
  }
}

proc port_clock {name} {
  if {[string match xgmii_* $name]} {
    return xgmii_clk
  }
  return core_clk
}

foreach port $data_inputs {
  set clock [port_clock [get_full_name $port]]
  set period [get_property [get_clocks -quiet $clock] period]
  if {$period eq ""} {
    set clock core_clk
    set period $core_period
  }
  set_input_delay -clock $clock -max [expr {$port_share * $period}] $port
  set_input_delay -clock $clock -min 0 $port
}
foreach port [all_outputs] {
  set clock [port_clock [get_full_name $port]]
  set period [get_property [get_clocks -quiet $clock] period]
  if {$period eq ""} {
    set clock core_clk
    set period $core_period
  }
  set_output_delay -clock $clock -max [expr {$port_share * $period}] $port
  set_output_delay -clock $clock -min 0 $port
}

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The reset nets are buffered only at placement, so the reset inputs are left
# out of timing until then.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

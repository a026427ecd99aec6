# =============================================================================
# constraints.sdc : layout clocks and port delays
# =============================================================================

# Times are in ps, the unit of the ASAP7 libraries.

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
set core_period  2222
set xgmii_period 6400

create_clock -name core_clk -period $core_period [get_ports core_clk]
set_clock_uncertainty 50 [get_clocks core_clk]

set clock_names {core_clk}
if {[llength [get_ports -quiet xgmii_clk]] > 0} {
  create_clock -name xgmii_clk -period $xgmii_period [get_ports xgmii_clk]
  set_clock_uncertainty 50 [get_clocks xgmii_clk]
  lappend clock_names xgmii_clk

  # The clocks are unrelated. Every path between them is bounded by one core
  # period of data path and has no hold check. The bound keeps the bits of a
  # Gray pointer within one period of the receiving clock, and a
  # configuration value or progress snapshot shorter than the synchronized
  # handshake that guards it. Asynchronous clock groups would cut these
  # paths ahead of any exception, so none are set. FIFO storage is
  # a RAM macro with no arc from write to read, so its read is not
  # timed here.
  foreach {launch capture} {core_clk xgmii_clk xgmii_clk core_clk} {
    set_max_delay -ignore_clock_latency \
      -from [get_clocks $launch] -to [get_clocks $capture] $core_period
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# The far side of a port takes 30% of the period at most. An input changes no
# earlier than 5% of the period after the edge, and the far side of an output
# needs no hold time.
set max_share       0.30
set min_input_share 0.05

proc port_clock {name} {
  if {[string match xgmii_* $name]} {
    return xgmii_clk
  }
  return core_clk
}

foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact $clock_names $name] >= 0} {
    continue
  }
  set clock  [port_clock $name]
  set period [get_property [get_clocks $clock] period]
  set_input_delay -clock $clock -max [expr {$max_share * $period}] $port
  set_input_delay -clock $clock -min [expr {$min_input_share * $period}] $port
  set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $port
}

foreach port [all_outputs] {
  set clock  [port_clock [get_full_name $port]]
  set period [get_property [get_clocks $clock] period]
  set_output_delay -clock $clock -max [expr {$max_share * $period}] $port
  set_output_delay -clock $clock -min 0 $port
}

set_load 3.898 [all_outputs]

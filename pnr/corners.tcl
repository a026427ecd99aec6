# =============================================================================
# corners.tcl : worst setup and hold slack of each corner
# =============================================================================
# Runs after the flow's final report, or on its own through the flow's
# `make run RUN_SCRIPT=pnr/corners.tcl` on a finished layout.

if {[ord::get_db_block] eq "NULL"} {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  if {[file exists $::env(RESULTS_DIR)/6_final.spef]} {
    read_spef $::env(RESULTS_DIR)/6_final.spef
  }
  set_propagated_clock [all_clocks]
}

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report [format "%-6s %12s %12s" corner setup_ps hold_ps]
foreach scene [sta::scenes] {
  set setup [sta::format_time [sta::worst_slack_scene $scene max] 2]
  set hold  [sta::format_time [sta::worst_slack_scene $scene min] 2]
  puts $report [format "%-6s %12s %12s" $scene $setup $hold]
}
close $report

# =============================================================================
# elab.tcl : structural checks on the elaborated design
# =============================================================================

yosys hierarchy -check -top arn_switch
yosys proc
yosys flatten
yosys opt_clean

# latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert

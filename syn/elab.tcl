# =============================================================================
# elab.tcl : structural checks on the elaborated design
# =============================================================================
# read_slang hands over one flattened module without processes, so proc and
# flatten find nothing to do. They stay in case that changes. The design is
# not cleaned before the check: opt_clean and the constant folding of proc
# only remove cells and wires, so the check of the whole netlist finds every
# problem it found after them, and it costs less than the cleaning.

yosys hierarchy -check -top arn_switch
yosys proc -noopt
yosys flatten

# latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert

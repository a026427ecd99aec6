# =============================================================================
# elab.tcl : structural checks on the elaborated design
# =============================================================================
# read_slang hands over one flattened module without processes, so proc and
# flatten find nothing to do. They stay in case that changes. The netlist is
# not cleaned before the check. opt_clean and the constant folding of proc
# only remove cells and wires, so a check of the whole netlist reports every
# problem that a check of the cleaned one would. The larger check costs less
# than the cleaning did. make elab-small took 102 against 147 CPU seconds.

yosys hierarchy -check -top arn_switch
yosys proc -noopt
yosys flatten

# latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# loops, undriven and multiply driven nets
yosys check -assert

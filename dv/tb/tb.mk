# =============================================================================
# tb.mk : top-level testbench builds and runs
# =============================================================================

VER_BUILD   ?= build/ver
VER_FLAGS   := --binary --timing --assert -Wall --x-initial unique --x-assign unique \
               --top-module arn_tb_top -j 2
VER_SOURCES := dv/tb/arn_tb.vlt -F rtl/arn_switch.f -F rtl/arn_checkers.f -f dv/tb/tb.f \
               +define+ARN_TB_REGS_TABLE +incdir+$(VER_BUILD)/regs
VER_SEED    ?= 1
VER_RUNARGS := +verilator+rand+reset+2 +verilator+seed+$(VER_SEED)

VER_DEFINES_default :=
VER_DEFINES_small   := +define+ARN_NUM_PORTS=4 +define+ARN_BUFFER_BYTES=262144 \
                       +define+ARN_NUM_STREAMS=256
VER_DEFINES_large   := +define+ARN_NUM_PORTS=12 +define+ARN_BUFFER_BYTES=4194304 \
                       +define+ARN_NUM_STREAMS=4096

# One line per run of dv/tb/tests.txt, as build/test
VER_RUNS := $(shell awk '!/^\#/ && NF == 2 {print $$1 "/" $$2}' dv/tb/tests.txt)

.PHONY: ver-build ver-test
ver-build: $(VER_BUILD)/default/arn_tb $(VER_BUILD)/small/arn_tb $(VER_BUILD)/large/arn_tb

# Register table from the C header, compiled into every build
$(VER_BUILD)/regs/arn_regs_table.svh: include/arn_regs.h dv/scripts/regs_header.py
	python3 dv/scripts/regs_header.py --header include/arn_regs.h --out $(VER_BUILD)/regs

$(VER_BUILD)/%/arn_tb: $(wildcard rtl/*/*.sv dv/tb/*.sv dv/model/*.sv) dv/tb/tb.f dv/tb/arn_tb.vlt \
                       $(VER_BUILD)/regs/arn_regs_table.svh
	@mkdir -p $(@D)
	verilator $(VER_FLAGS) $(VER_DEFINES_$*) --Mdir $(VER_BUILD)/$* -o arn_tb $(VER_SOURCES)

ver-test: $(addprefix $(VER_BUILD)/run/,$(addsuffix /passed,$(VER_RUNS)))

# A run passes when the testbench and the tshark check both pass
.SECONDEXPANSION:
$(VER_BUILD)/run/%/passed: $(VER_BUILD)/$$(word 1,$$(subst /, ,$$*))/arn_tb dv/scripts/check_pcap.py
	@mkdir -p $(@D)
	$< +TEST=$(word 2,$(subst /, ,$*)) $(VER_RUNARGS) +CASES=dv/tests/cases \
	  +OUTDIR=$(@D) > $(@D)/sim.log 2>&1 || (tail -n 40 $(@D)/sim.log; false)
	@grep -h "^FIGURE\|^RESULT" $(@D)/sim.log
	python3 dv/scripts/check_pcap.py $(@D)
	@touch $@

# Stimulus files are committed; this target rebuilds them with scapy
.PHONY: ver-cases
ver-cases:
	python3 dv/scripts/gen_frames.py --out dv/tests/cases

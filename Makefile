# =============================================================================
# Makefile : lint, tests, elaboration, models and mutants
# =============================================================================

SHELL      := /bin/bash
JOBS       ?= $(shell nproc)
SEED       ?= 1
CHECK      := scripts/check.sh

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
BUILDS          := default small large
DEFINES_default :=
DEFINES_small   := ARN_NUM_PORTS=4 ARN_BUFFER_BYTES=262144 ARN_NUM_STREAMS=256
DEFINES_large   := ARN_NUM_PORTS=12 ARN_BUFFER_BYTES=4194304 ARN_NUM_STREAMS=4096

vdefs = $(foreach d,$(DEFINES_$(1)),+define+$(d))
sdefs = $(foreach d,$(DEFINES_$(1)),-D$(d))

RTL_F      := rtl/arn_switch.f
CHECKERS_F := rtl/arn_checkers.f

VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal \
                 --x-initial unique --x-assign unique -j 2
SIM_ARGS      := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<name>/tb.f with top module tb_<name>
# -----------------------------------------------------------------------------
UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))

.PHONY: all ci lint elab test unit top model mutants clean summary synth synth-small
all: ci

ci: lint test elab mutants
	@scripts/summary.sh

summary:
	@scripts/summary.sh

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------
lint: $(addprefix lint-verilator-,$(BUILDS)) $(addprefix lint-slang-,$(BUILDS))

lint-verilator-%:
	@$(CHECK) lint-verilator-$* -- verilator --lint-only -Wall --top-module arn_switch \
	  $(call vdefs,$*) -F $(RTL_F) -F $(CHECKERS_F)

lint-slang-%:
	@$(CHECK) lint-slang-$* -- slang --top arn_switch $(call sdefs,$*) \
	  -F $(RTL_F) -F $(CHECKERS_F)

# -----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p build/elab
	@$(CHECK) elab-$* -- env TMPDIR=/tmp yosys -q -l build/elab/$*.log \
	  -p "read_slang --top arn_switch $(call sdefs,$*) -F $(RTL_F); tcl syn/elab.tcl"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
test: unit top

unit: $(addprefix unit-,$(UNIT_TESTS))

unit-%:
	@mkdir -p build/unit/$*
	@$(CHECK) unit-$*-build -- $(VERILATOR_SIM) --top-module tb_$* \
	  -f dv/unit/$*/tb.f --Mdir build/unit/$* -o Vtb_$*
	@if [ -f build/results/unit-$*-build.pass ]; then \
	  $(CHECK) unit-$* --sim -- build/unit/$*/Vtb_$* $(SIM_ARGS); \
	else \
	  $(CHECK) unit-$* --sim -- false; \
	fi

# top-level tests: dv/tb/tests.txt holds "<build> <test>" per line
TOP_TESTS  := $(shell [ -f dv/tb/tests.txt ] && awk '!/^\#/ && NF == 2 {print $$1"."$$2}' dv/tb/tests.txt)

top: $(addprefix top-,$(TOP_TESTS))

# The register table is taken from the C header, so the header is checked
# against the RTL.
top-build-%:
	@mkdir -p build/top/$*/regs
	@$(CHECK) top-build-$* -- bash -c "python3 dv/scripts/regs_header.py \
	  --header include/arn_regs.h --out build/top/$*/regs && \
	  $(VERILATOR_SIM) --top-module arn_tb_top $(call vdefs,$*) \
	  dv/tb/arn_tb.vlt -F $(RTL_F) -F $(CHECKERS_F) -f dv/tb/tb.f \
	  +define+ARN_TB_REGS_TABLE +incdir+build/top/$*/regs --Mdir build/top/$* -o arn_tb"

# a run passes when the testbench and the independent pcap decode both pass
.SECONDEXPANSION:
top-%: top-build-$$(firstword $$(subst ., ,$$*))
	@b=$(firstword $(subst ., ,$*)); t=$(word 2,$(subst ., ,$*)); out=build/top/$$b/run/$$t; \
	mkdir -p $$out; \
	if [ -f build/results/top-build-$$b.pass ]; then \
	  $(CHECK) top-$$b-$$t -- bash -c "build/top/$$b/arn_tb +TEST=$$t $(SIM_ARGS) \
	    +CASES=dv/tests/cases +OUTDIR=$$out && python3 dv/scripts/check_pcap.py $$out"; \
	else \
	  $(CHECK) top-$$b-$$t -- false; \
	fi

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------
model:
	@model/run_models.sh

# -----------------------------------------------------------------------------
# Synthesis and timing on ASAP7, unit by unit (outside CI)
# -----------------------------------------------------------------------------
synth:
	@$(CHECK) synth -- syn/synth.sh -b default

synth-small:
	@$(CHECK) synth-small -- syn/synth.sh -b small

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs from the mutant table, each on a copy
# -----------------------------------------------------------------------------
mutants:
	@scripts/mutants.py run --jobs $(JOBS) || touch build/results/mutants-run.fail

clean:
	rm -rf build

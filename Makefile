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

# Line, branch and user coverage on every model, read by make coverage. On the
# time unit's model it cost 45.8 against 41.9 CPU seconds to compile and
# nothing measurable to run (1.3 s).
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage.vlt

VERILATOR_RUN := verilator --binary --timing --assert -Wno-fatal \
                 --x-initial unique --x-assign unique $(COVERAGE_FLAGS)

# Compiler cache for the generated C++. A mutant row rebuilds its unit with
# one line changed, so most of its objects come from the cache. The cache
# sits in the build folder, where CI finds it with an empty home, and a
# mutant's copy of the tree inherits it. Verilator's precompiled headers are
# rewritten by every build, so their time stamps are left out of the hash.
# GCC writes a different precompiled header each time, so scripts/objcache.sh
# gives each header a checksum of its preprocessed text, which the cache
# hashes in its place.
OBJCACHE ?= $(if $(shell command -v ccache),$(CURDIR)/scripts/objcache.sh)
export OBJCACHE
export CCACHE_DIR        ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR    ?= $(CURDIR)
export CCACHE_NOHASHDIR  := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_PCH_EXTSUM := 1

# The cache hashes the locale variables. Python sets LC_CTYPE for the
# programs it starts when it finds the C locale, so a mutant row, which
# scripts/mutants.py starts, would compile in another locale than its unit's
# build and miss every entry of it.
export PYTHONCOERCECLOCALE := 0

# Top-level models are compiled at -O1. Verilator's default of -Os costs far
# more than -O1 on the large files of a top-level model and runs no faster:
# the default model's largest file (2.4 MB of C++) took 265 CPU seconds at
# -Os, 49 at -O1 and 7 at -O0. The sched model compiled in 158 CPU seconds
# and ran in 60 at -Os, against 141 and 52 at -O1, and the bm model in 262
# and 23 at -Os, against 210 and 15 at -O1 (make unit-sched and make unit-bm
# on this machine at a load of about 38).
# GCC spent over half of an optimized compile walking aliases in the large
# generated functions. With the walks capped, one file of the default model
# took 9.9 against 24.4 CPU seconds at -O1, with the same code size. The
# run-time library of a top-level model is compiled at -O3, because every
# checker queries its assertion controls on every cycle. The queries took
# 19 % of make top-default.line_rate at -Os and 9 % at -O3. With the testbench
# changes of the same build, the run took 62.9 against 71.4 CPU seconds,
# both models run side by side at a load of about 40.
# No file of the design code is moved to -O0, because none is cold. Under
# perf the generated design functions took 85 % of make
# top-default.line_rate and 88 % of make top-default.gate_shaper, spread over
# all 44 fast files of the default model, and the least used file of over a
# megabyte still took about 0.25 % of either run. Six of those files compiled
# in 4.3 to 9.7 CPU seconds each at -O0 against 6.1 to 18.6 at -O1. One of
# them took 0.45 % of both runs and would save 7.6 CPU seconds of make
# top-build-default, which would pay off over the 2,991 CPU seconds of the
# default tests only if -O0 ran it less than 1.6 times as slow as -O1. With
# every design file at -O0, make top-default.line_rate took 122.2 against
# 18.3 CPU seconds, both models run side by side.
# Splitting the generated functions at 2,000 statements (Verilator splits at
# 20,000) did not help: make top-build-default took 591 against 587 CPU
# seconds, and make top-default.mm_verify ran in 243 against 232, both models
# run side by side at a load of about 20.
ALIAS_LIMITS   := -CFLAGS --param=sccvn-max-alias-queries-per-access=64 \
                  -CFLAGS --param=dse-max-alias-queries-per-store=32
TOP_OPT        := OPT_FAST=-O1 OPT_GLOBAL=-O3

# Unit models are compiled by scripts/unit_model.sh, which puts the files
# that hold only testbench initial processes at -O0 and the design code at
# the unit's level. Most unit runs take seconds while their models take
# minutes to compile, so most units are compiled at -O0. The units listed in
# UNIT_OPTIMIZED run longer than their optimized compile takes, and their
# design code is compiled at -O1. CPU seconds to compile and run, measured
# on one model each: bm 57 and 104 at -O0, 139 and 11 at -Os, sched 25 and
# 120 at -O0, 39 and 15 at -Os, mac_rx 184 and 10 at -O0, 275 and 1 at -O1,
# mac_tx 79 and 111 at -O0, 106 and 38 with its design code at -O1 (make
# unit-mac_rx and make unit-mac_tx on this machine at a load of about 30).
# The run-time library is compiled at -O3 for every unit. The sched model
# ran in 28 CPU seconds against 51 with it at -O0, and the library took 39
# CPU seconds to compile (its make unit-build-sched command without the
# compiler cache, at a load of about 35).
# mac_link took 67 and 4 at -O0 (its make unit-build-mac_link command
# without the compiler cache, at a load of about 35) against 228 to compile
# at -O1 (make checks).
# Verilator's gate optimization is left out of the unit models. It took 267
# of the 282 s that Verilator spent on the mac_rx model, and the C++ it
# generates without it is no larger. Verilator took 5.7 against 79.3 CPU
# seconds for that model and 7.2 against 10.6 for the bm model, whose C++
# grew by 0.14 % (make unit-build-mac_rx, and Verilator alone on bm).
UNIT_VERILATOR := $(filter-out --binary,$(VERILATOR_RUN)) --cc --exe --main --timing -j 2 -fno-gate
UNIT_OPTIMIZED := bm sched mac mac_tx
unit_level      = $(if $(filter $(1),$(UNIT_OPTIMIZED)),-O1,-O0)

# Verilator joins its .cpp files into as many as it has build jobs. A unit
# with mutant rows keeps them apart, so a row recompiles only the file that
# holds its line and takes the others from the compiler cache. make
# mutant-M23 took 41 CPU seconds with the files of the sched model joined in
# two and 23 with them apart.
unit_groups     = $(if $(shell awk -F'\t' '$$7 ~ /^unit-$(1)(\.|$$)/' dv/mutants.tsv 2>/dev/null),--output-groups 256)
SIM_ARGS      := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# A model is built again only when its last build failed or a file it may
# read, or the Makefile, is newer than it, so every later check of the same
# tree runs the one model: model_fresh CHECK MODEL FOLDERS.
model_fresh    = [ -f build/results/$(1).pass ] && [ -x $(2) ] && \
                 [ -z "$$(find $(3) Makefile -newer $(2) -print -quit)" ]

# -----------------------------------------------------------------------------
# Unit tests: dv/unit/<name>/tb.f with top module tb_<name>
# -----------------------------------------------------------------------------
# A unit folder with a cases file runs each case it lists as its own check
# (unit-<name>.<case>) on the one build of the unit.
UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
unit_cases  = $(shell [ -f dv/unit/$(1)/cases ] && sed -e 's/\#.*//' dv/unit/$(1)/cases)
UNIT_SPLIT := $(foreach u,$(UNIT_TESTS),$(if $(call unit_cases,$(u)),$(u)))
UNIT_WHOLE := $(filter-out $(UNIT_SPLIT),$(UNIT_TESTS))
UNIT_CASES := $(foreach u,$(UNIT_SPLIT),$(addprefix unit-$(u).,$(call unit_cases,$(u))))

.PHONY: all ci lint elab test unit top model mutants clean summary synth synth-small synth-large
.PHONY: pnr pnr-report netlist-test
all: ci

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

unit: $(addprefix unit-,$(UNIT_TESTS)) unit-bm-tie_turns

.PHONY: $(addprefix unit-,$(UNIT_TESTS)) $(addprefix unit-build-,$(UNIT_TESTS)) $(UNIT_CASES) unit-bm-tie_turns

$(addprefix unit-build-,$(UNIT_TESTS)): unit-build-%:
	@if $(call model_fresh,unit-$*-build,build/unit/$*/Vtb_$*,rtl dv/unit); then \
	  echo "unit-$*-build is up to date"; \
	else \
	  mkdir -p build/unit/$*; \
	  $(CHECK) unit-$*-build -- scripts/unit_model.sh build/unit/$* Vtb_$* $(call unit_level,$*) -- \
	    $(UNIT_VERILATOR) $(call unit_groups,$*) --top-module tb_$* \
	    -f dv/unit/$*/tb.f --Mdir build/unit/$* -o Vtb_$*; \
	fi

$(addprefix unit-,$(UNIT_WHOLE)): unit-%: unit-build-%
	@if [ -f build/results/unit-$*-build.pass ]; then \
	  rm -f build/unit/$*/coverage.dat; \
	  $(CHECK) unit-$* --sim -- build/unit/$*/Vtb_$* $(SIM_ARGS) \
	    +verilator+coverage+file+build/unit/$*/coverage.dat; \
	else \
	  $(CHECK) unit-$* --sim -- false; \
	fi

.SECONDEXPANSION:
$(UNIT_CASES): unit-%: unit-build-$$(firstword $$(subst ., ,$$*))
	@u=$(firstword $(subst ., ,$*)); \
	if [ -f build/results/unit-$$u-build.pass ]; then \
	  c=$(word 2,$(subst ., ,$*)); rm -f build/unit/$$u/coverage-$$c.dat; \
	  $(CHECK) unit-$* --sim -- build/unit/$$u/Vtb_$$u $(SIM_ARGS) +CASE=$$c \
	    +verilator+coverage+file+build/unit/$$u/coverage-$$c.dat; \
	else \
	  $(CHECK) unit-$* --sim -- false; \
	fi

$(addprefix unit-,$(UNIT_SPLIT)): unit-%: $$(addprefix unit-$$*.,$$(call unit_cases,$$*))

# The tie-turns phase of the buffer manager runs as a check of its own, on the
# unit's model, so the unit's mutant rows do not run it. Its coverage is not
# merged.
unit-bm-tie_turns: unit-build-bm
	@if [ -f build/results/unit-bm-build.pass ]; then \
	  $(CHECK) unit-bm-tie_turns --sim -- build/unit/bm/Vtb_bm $(SIM_ARGS) +tie_turns \
	    +verilator+coverage+file+build/logs/unit-bm-tie_turns.dat; \
	else \
	  $(CHECK) unit-bm-tie_turns --sim -- false; \
	fi

# top-level tests: dv/tb/tests.txt holds "<build> <test>" per line
TOP_TESTS  := $(shell [ -f dv/tb/tests.txt ] && awk '!/^\#/ && NF == 2 {print $$1"."$$2}' dv/tb/tests.txt)

top: $(addprefix top-,$(TOP_TESTS))

# The register table is taken from the C header, so the header is checked
# against the RTL. Verilator joins a model's C++ into as many files as it has
# jobs unless told otherwise, so at two jobs the 58 MB of fast-path C++ of
# the default model went into two files. The models are joined into eight
# files instead, which keeps each compile smaller and lets a build on any
# number of cores balance its jobs, at about six CPU seconds a file to read
# the model's header. CI gives the twelve-port and default models, which head the two
# longest chains, more jobs than a hand run takes on a shared machine. On
# this machine at a load of about 20, make top-build-large took 1,147 s with
# two jobs and 744 s with six (1,378 and 1,289 CPU seconds with the
# stream_fill run that followed), at -Os and before the files were joined
# into eight. make top-build-default took 806 CPU seconds before the alias
# limits and the -O3 library, and 643 after (two jobs, load about 25), of
# which Verilator itself took 46 and 50.
TOP_JOBS   ?= 2
TOP_GROUPS := --output-groups 8

# The test packages hold the sequences of the tests, which run once, and
# dv/scripts/top_model.sh compiles their classes at -O0. Verilator had put
# them into one group with the testbench and part of the design, which took
# 152 CPU seconds at -O1 and was the last file of make top-build-default to
# finish. The rest of that group took 51 and the test classes 41 at -O0.
# Six default tests (smoke, rx_errors, cpu_stream, mm_mixed, gate_timing and
# line_rate) simulated in 197.2 against 194.1 CPU seconds, run side by side
# at a load of about 40 and within the spread of a single test. With the
# test classes at -O0, make top-build-large took 806 CPU seconds (three jobs,
# load about 30), of which the test classes took 38.
TOP_TEST_PACKAGES := arn_tb_tests_pkg arn_tb_stream_tests_pkg arn_tb_gate_tests_pkg \
                     arn_tb_isolation_pkg arn_tb_limits_tests_pkg arn_tb_preempt_tests_pkg \
                     arn_tb_cover_tests_pkg
TOP_TEST_PACKAGES += arn_tb_table_tests_pkg
TOP_TEST_PACKAGES += arn_tb_reset_tests_pkg
TOP_TEST_PACKAGES += arn_tb_overload_tests_pkg
TOP_TEST_PACKAGES += arn_tb_read_tests_pkg
TOP_TEST_PACKAGES += arn_tb_fifo_tests_pkg
TOP_TEST_PACKAGES += arn_tb_residence_tests_pkg
TOP_TEST_PACKAGES += arn_tb_start_tests_pkg
TOP_TEST_PACKAGES += arn_tb_start_limit_tests_pkg
TOP_TEST_PACKAGES += arn_tb_order_tests_pkg
TOP_VERILATOR     := $(filter-out --binary,$(VERILATOR_RUN)) --cc --exe --main --timing $(ALIAS_LIMITS)

top-build-%:
	@if $(call model_fresh,top-build-$*,build/top/$*/arn_tb,rtl dv/tb dv/model dv/probes dv/scripts include); then \
	  echo "top-build-$* is up to date"; \
	else \
	  mkdir -p build/top/$*/regs; \
	  $(CHECK) top-build-$* -- bash -c "python3 dv/scripts/regs_header.py \
	    --header include/arn_regs.h --out build/top/$*/regs && \
	    dv/scripts/top_model.sh build/top/$* Varn_tb_top '$(TOP_TEST_PACKAGES)' -- \
	    $(TOP_VERILATOR) -j $(TOP_JOBS) $(TOP_GROUPS) --top-module arn_tb_top $(call vdefs,$*) \
	    dv/tb/arn_tb.vlt -F $(RTL_F) -F $(CHECKERS_F) -f dv/tb/tb.f \
	    +define+ARN_TB_REGS_TABLE +incdir+build/top/$*/regs --Mdir build/top/$* -o arn_tb \
	    -- -j $(TOP_JOBS) $(TOP_OPT)"; \
	fi

# a run passes when the testbench and the independent pcap decode both pass
top-%: top-build-$$(firstword $$(subst ., ,$$*))
	@b=$(firstword $(subst ., ,$*)); t=$(word 2,$(subst ., ,$*)); out=build/top/$$b/run/$$t; \
	mkdir -p $$out; rm -f $$out/coverage.dat; \
	if [ -f build/results/top-build-$$b.pass ]; then \
	  $(CHECK) top-$$b-$$t -- bash -c "build/top/$$b/arn_tb +TEST=$$t $(SIM_ARGS) \
	    +CASES=dv/tests/cases +OUTDIR=$$out +verilator+coverage+file+$$out/coverage.dat && \
	    python3 dv/scripts/check_pcap.py $$out"; \
	else \
	  $(CHECK) top-$$b-$$t -- false; \
	fi

# -----------------------------------------------------------------------------
# Coverage: merged from the data files of the unit and top-level runs
# -----------------------------------------------------------------------------
# make coverage runs the tests first, and CI reads the data its own runs left.
COVERAGE_REPORT := python3 dv/scripts/coverage_report.py --out build/coverage

.PHONY: coverage coverage-report
coverage: test
	@$(CHECK) coverage -- $(COVERAGE_REPORT)

coverage-report:
	@$(CHECK) coverage -- $(COVERAGE_REPORT)

# -----------------------------------------------------------------------------
# Formal: every task of every SymbiYosys file under dv/unit/*/formal
# -----------------------------------------------------------------------------
# Every task is sized to finish in about five minutes of CPU time on one
# core, and one that runs past FORMAL_TIMEOUT seconds of wall time fails. The
# limit leaves room for a machine whose cores are all busy, where the longest
# task (sched.sched_gate.engine, 156 CPU seconds) took 554 s. An undecided or
# failed task fails.
# FORMAL_SKIP lists tasks that are not run, each with its reason in the
# known-issues list.
FORMAL_SKIP    := async_fifo.async_fifo.prove_pdr async_fifo.async_fifo.cover \
                  sched.sched_gate.cover_hold sched.sched_gate.cover_express
FORMAL_TIMEOUT ?= 900
FORMAL_FILES   := $(sort $(wildcard dv/unit/*/formal/*.sby))
sby_tasks       = $(shell awk '/^\[/ {keep = ($$0 == "[tasks]"); next} keep && NF {print $$1}' $(1))
FORMAL_ALL     := $(foreach f,$(FORMAL_FILES),\
                    $(addprefix $(word 3,$(subst /, ,$(f))).$(basename $(notdir $(f))).,$(call sby_tasks,$(f))))
FORMAL_TASKS   := $(filter-out $(FORMAL_SKIP),$(FORMAL_ALL))

.PHONY: formal $(addprefix formal-,$(FORMAL_ALL))
formal: $(addprefix formal-,$(FORMAL_TASKS))

# a task passes when sby exits 0 and its status file reads PASS
$(addprefix formal-,$(FORMAL_ALL)): formal-%:
	@u=$(word 1,$(subst ., ,$*)); f=$(word 2,$(subst ., ,$*)); t=$(word 3,$(subst ., ,$*)); \
	out=$(CURDIR)/build/formal/$*; mkdir -p build/formal; \
	$(CHECK) formal-$* -- bash -c "cd dv/unit/$$u/formal && \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $$out $$f.sby $$t && grep -q '^PASS' $$out/status"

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

synth-large:
	@$(CHECK) synth-large -- syn/synth.sh -b large

# -----------------------------------------------------------------------------
# Layout on ASAP7 and netlist tests (outside CI)
# -----------------------------------------------------------------------------
# Each unit of pnr/units.txt goes through the OpenROAD flow on a copy of the
# tree in PNR_RUNS, one at a time, on NUM_CORES threads (default 4).
PNR_RUNS ?= build/pnr

pnr:
	@mkdir -p $(PNR_RUNS)
	@$(CHECK) pnr -- pnr/pnr.sh $(PNR_RUNS)

pnr-report:
	@$(CHECK) pnr-report -- pnr/report.py $(PNR_RUNS)

# The netlist tests read the unit netlists of make synth-small and run the
# top-level test NETLIST_TEST on the switch built from them.
NETLIST_TEST ?= smoke

netlist-test:
	@$(CHECK) netlist-test -- env NETLIST_TEST=$(NETLIST_TEST) pnr/netlist_test.sh $(PNR_RUNS)

# -----------------------------------------------------------------------------
# Mutants: deliberate test bugs from the mutant table, each on a copy
# -----------------------------------------------------------------------------
# Every row is its own check, so rows share the job slots with the tests.
MUTANT_IDS := $(shell awk -F'\t' '!/^\#/ && NF {print $$1}' dv/mutants.tsv 2>/dev/null)

.PHONY: mutants-table $(addprefix mutant-,$(MUTANT_IDS))
mutants: mutants-table $(addprefix mutant-,$(MUTANT_IDS))

mutants-table:
	@scripts/mutants.py check || touch build/results/mutants-table.fail

# A row waits for its unit's own build, which fills the compiler cache that
# the row's copy then reads. A row's own make joins the job server, so a unit
# run in cases shares the job slots.
MUTANT_UNITS := $(shell awk -F'\t' '!/^\#/ && NF {u = $$7; sub(/^unit-/, "", u); sub(/\..*/, "", u); \
                  print $$1 ":" u}' dv/mutants.tsv 2>/dev/null)
mutant_unit   = $(patsubst $(1):%,%,$(filter $(1):%,$(MUTANT_UNITS)))
MUTANT_NICE  ?=

$(addprefix mutant-,$(MUTANT_IDS)): mutant-%: unit-build-$$(call mutant_unit,$$*)
	@$(MUTANT_NICE) scripts/mutants.py run --jobs 1 $* || { mkdir -p build/results; touch build/results/mutant-$*.fail; }

# -----------------------------------------------------------------------------
# Start order
# -----------------------------------------------------------------------------
# make starts jobs in the order of its goals, so a hand run can name
# long-first ahead of the others to start the longest chains at once. Names
# that are no longer targets drop out. The units are ordered by the wall time
# of one build and run (make unit-NAME on this machine at a load of about 12):
# fwd 64 s and 36 s, sched 43 s and 22 s, bm 55 s and 9 s.
LONG_UNITS  := fwd_s4096 fwd sched bm
unit_rows    = $(shell awk -F'\t' '!/^\#/ && NF {u = $$7; sub(/^unit-/, "", u); sub(/\..*/, "", u); \
                 if (u == "$(1)") print "mutant-" $$1}' dv/mutants.tsv 2>/dev/null)
LONG_FIRST  := top-default.mm_verify top-large.stream_fill top-build-small \
               $(foreach u,$(LONG_UNITS),$(call unit_rows,$(u)) unit-$(u))

CHECK_TARGETS := $(addprefix top-build-,$(BUILDS)) $(addprefix top-,$(TOP_TESTS)) \
                 $(addprefix unit-build-,$(UNIT_TESTS)) $(addprefix unit-,$(UNIT_TESTS)) \
                 $(UNIT_CASES) $(addprefix mutant-,$(MUTANT_IDS)) $(addprefix formal-,$(FORMAL_TASKS))

.PHONY: long-first
long-first: $(filter $(CHECK_TARGETS),$(LONG_FIRST))

# -----------------------------------------------------------------------------
# CI: one make per part, all on one job server
# -----------------------------------------------------------------------------
# Within one make, a target whose prerequisites have just finished is started
# only after every other target that was ready in the same pass has started.
# In a single make, the twelve-port tests therefore waited for their model
# until the last mutant row was under way. CI runs each top-level build with
# its own tests, the units with lint, elaboration and the mutant rows, and the
# proofs as separate makes that share the job slots, and each make names its
# longest checks first. The mutant rows follow their unit's build in the same make,
# so they read its objects from the compiler cache, and they run at a lower
# priority, so the top-level chains, which are the longest, take the cores
# they need first. A top-level build compiles with up to six jobs of its own,
# but never more than the machine has (JOBS).
CI_PARTS         := top-large top-default units top-small formal
CI_LONG_TOP      := top-large.stream_fill top-default.mm_verify
ci_top            = $(filter top-$(1).%,$(CI_LONG_TOP)) \
                    $(filter-out $(CI_LONG_TOP),$(addprefix top-,$(filter $(1).%,$(TOP_TESTS))))
ci_jobs           = $(shell echo $$(( $(JOBS) < $(1) ? $(JOBS) : $(1) )))
CI_GOALS_top-large   = $(call ci_top,large)
CI_GOALS_top-default = $(call ci_top,default)
CI_GOALS_top-small   = $(call ci_top,small)
CI_GOALS_units       = $(addprefix unit-,$(filter $(UNIT_TESTS),$(LONG_UNITS))) elab-large elab-default \
                       $(foreach u,$(LONG_UNITS),$(call unit_rows,$(u))) lint unit elab mutants
CI_VARS_top-large    := TOP_JOBS=$(call ci_jobs,6)
CI_VARS_top-default  := TOP_JOBS=$(call ci_jobs,4)
CI_VARS_units        := MUTANT_NICE="nice -n 10"
CI_GOALS_formal      = formal

.PHONY: checks $(addprefix ci-,$(CI_PARTS))
ci: checks
	@scripts/summary.sh

checks: $(addprefix ci-,$(CI_PARTS))
	@$(CHECK) coverage -- $(COVERAGE_REPORT)

$(addprefix ci-,$(CI_PARTS)): ci-%:
	+@$(CI_NICE_$*) $(MAKE) --no-print-directory $(CI_VARS_$*) $(CI_GOALS_$*)

clean:
	rm -rf build

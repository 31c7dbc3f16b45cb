# Medway-SF build and test

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
GCC ?= gcc
JOBS ?= $(shell nproc)
comma := ,
space := $(empty) $(empty)

LARGE_F := rtl/msf_large.f
SMALL_F := rtl/msf_small.f
SMALL_PARAMS := -GNUM_LAYERS=4 -GNUM_STRIPS=256 -GNUM_PORTS=2 -GNUM_SLOPES=32 \
                -GNUM_BINS=64 -GNUM_SEGMENTS=2 -GLINK_W=16 -GHB_SLOTS=12
# The reduced build of the layout flow keeps its sizes in its own file list
REDUCED_F := syn/msf_reduced.f
REDUCED_PARAMS := $(shell grep '^-G' $(REDUCED_F))
BUILD_F_large := $(LARGE_F)
BUILD_F_small := $(SMALL_F)
BUILD_F_reduced := $(REDUCED_F)
# C++ optimization of the simulators. Hot files (evaluation) take SIM_OPT and
# cold files (construction, initial blocks, coverage set-up) take
# SIM_OPT_SLOW. They go through Verilator's own OPT_FAST and OPT_SLOW, because
# a level given with -CFLAGS would override both. The cold file of the large
# top-level coverage build holds one function of about 30,000 lines, which
# takes over an hour to compile at -O1. Planted-fault runs build many copies
# and use -O0 throughout. SIM_FLAGS adds Verilator options to a build, such as
# the ungrouped C++ files that let the planted-fault copies share a compile cache.
COVERAGE ?= 0
SIM_OPT ?= -O1
SIM_OPT_SLOW ?= -O0
SIM_FLAGS ?=
VERILATOR_TB := --binary --timing --assert -Wno-fatal -Irtl --x-assign unique --x-initial unique \
                -O2 -MAKEFLAGS "OPT_FAST=$(SIM_OPT) OPT_GLOBAL=$(SIM_OPT) OPT_SLOW=$(SIM_OPT_SLOW)" \
                --build-jobs $(JOBS) $(SIM_FLAGS)

# With COVERAGE=1 the testbenches are built with line, branch and user
# coverage under their own folder, and every run writes its own data file,
# named by the shell variables of the run recipes.
ifeq ($(COVERAGE),1)
TB_BUILD := $(BUILD)/coverage
VERILATOR_TB += --coverage-line --coverage-user
SIM_COVERAGE = +verilator+coverage+file+$$dir/coverage$$seed.dat
else
TB_BUILD := $(BUILD)
endif

.PHONY: all lint lint-verilator lint-slang lint-header lint-checkers elab test test-unit test-model coverage mutants mutants-check mutants-prove clean

all: lint test elab

# Lint both shipped builds and the reduced build
lint: lint-verilator lint-slang lint-header lint-checkers

lint-verilator:
	@echo "lint: verilator large"
	$(VERILATOR) --lint-only -Wall -f $(LARGE_F) --top-module msf_top
	@echo "lint: verilator small"
	$(VERILATOR) --lint-only -Wall -f $(SMALL_F) --top-module msf_top
	@echo "lint: verilator reduced"
	$(VERILATOR) --lint-only -Wall -f $(REDUCED_F) --top-module msf_top

lint-slang:
	@echo "lint: slang large"
	$(SLANG) --quiet -f $(LARGE_F) --top msf_top
	@echo "lint: slang small"
	$(SLANG) --quiet -f $(SMALL_F) --top msf_top
	@echo "lint: slang reduced"
	$(SLANG) --quiet -f $(REDUCED_F) --top msf_top

lint-header:
	@echo "lint: register header"
	$(GCC) -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/msf_regs.h

# Elaborate msf_top of both shipped builds with the bound checkers
# The voting checker is left out because it needs the upset package of the
# top-level testbench, so the name check reads every checker. Width warnings
# are off because the checkers compare in 32-bit integers on purpose.
CHECKERS_WITH_TB := dv/checkers/msf_tmr_checker.sv
CHECKERS_ELAB := dv/tb/msf_ecc_pkg.sv \
                 $(filter-out $(CHECKERS_WITH_TB),$(sort $(wildcard dv/checkers/*.sv)))

lint-checkers:
	@echo "lint: checker names"
	@if grep -nE '(\b(tb_top|dut)|\$$root)\.' dv/checkers/*.sv; then \
	  echo "lint: FAIL a checker names a signal through a testbench"; exit 1; \
	fi
	@echo "lint: checkers verilator large"
	$(VERILATOR) --lint-only --assert -Wno-WIDTH -Irtl -f $(LARGE_F) --top-module msf_top $(CHECKERS_ELAB)
	@echo "lint: checkers verilator small"
	$(VERILATOR) --lint-only --assert -Wno-WIDTH -Irtl -f $(SMALL_F) --top-module msf_top $(CHECKERS_ELAB)
	@echo "lint: checkers slang large"
	$(SLANG) --quiet -Irtl -f $(LARGE_F) --top msf_top $(CHECKERS_ELAB)
	@echo "lint: checkers slang small"
	$(SLANG) --quiet -Irtl -f $(SMALL_F) --top msf_top $(CHECKERS_ELAB)

# Elaborate every build in Yosys
elab: $(BUILD)/elab_large.ok $(BUILD)/elab_small.ok $(BUILD)/elab_reduced.ok

$(BUILD)/elab_%.ok: rtl/*.v rtl/*.vh rtl/*.f $(REDUCED_F) syn/elab.tcl
	@mkdir -p $(BUILD)
	@echo "elab: $*"
	$(YOSYS) -q -l $(BUILD)/elab_$*.log -c syn/elab.tcl -- $(BUILD_F_$*)
	@touch $@

# Unit tests of the hardest units
UNIT_NAMES := voter collector fitter config merge fcmd i2c
UNIT_SEEDS := 1 2

test-unit: $(foreach unit,$(UNIT_NAMES),unit-$(unit)-large unit-$(unit)-small)

# Build and run one unit testbench in one build
define UNIT_RULES
$(TB_BUILD)/unit/$(1)/$(2)/Vtb: $(wildcard dv/unit/$(1)/*) $(wildcard rtl/*.v) rtl/msf_defs.vh $(wildcard dv/checkers/*.sv)
	@mkdir -p $$(dir $$@)
	@echo "unit: build $(1) $(2)"
	$(VERILATOR) $(VERILATOR_TB) $(3) -f dv/unit/$(1)/files.f --top-module tb_$(1) \
	  -Mdir $$(dir $$@) -o Vtb >$$(dir $$@)build.log 2>&1 || { tail -40 $$(dir $$@)build.log; exit 1; }

.PHONY: unit-$(1)-$(2)
unit-$(1)-$(2): $(TB_BUILD)/unit/$(1)/$(2)/Vtb
	@for seed in $(UNIT_SEEDS); do \
	  dir=$(TB_BUILD)/unit/$(1)/$(2); \
	  args="+seed=$$$$seed +verilator+seed+$$$$seed +verilator+rand+reset+2"; \
	  if [ -f dv/unit/$(1)/gen.py ]; then \
	    $(PYTHON) dv/unit/$(1)/gen.py $$$$dir/vectors_$$$$seed --seed $$$$seed --build $(2) || exit 1; \
	    args="$$$$args +vectors=$$$$(ls $$$$dir/vectors_$$$$seed/*.txt)"; \
	  fi; \
	  echo "unit: run $(1) $(2) seed $$$$seed"; \
	  rm -f $$$$dir/coverage$$$$seed.dat; \
	  status=0; $$$$dir/Vtb $$$$args $$(SIM_COVERAGE) > $$$$dir/run_$$$$seed.log 2>&1 || status=$$$$?; \
	  grep -E '^(PASS|FAIL)' $$$$dir/run_$$$$seed.log | tail -3; \
	  if [ $$$$status -ne 0 ] || ! grep -q '^PASS' $$$$dir/run_$$$$seed.log || grep -q '^FAIL' $$$$dir/run_$$$$seed.log; then \
	    echo "FAIL: unit $(1) $(2) seed $$$$seed"; exit 1; \
	  fi; \
	done
endef

$(foreach unit,$(UNIT_NAMES),$(eval $(call UNIT_RULES,$(unit),large,)))
# Small-build parameters each unit testbench declares
UNIT_SMALL_voter := -GNUM_LAYERS=4 -GNUM_STRIPS=256 -GNUM_SLOPES=32 -GNUM_BINS=64
UNIT_SMALL_collector := -GNUM_LAYERS=4 -GNUM_SLOPES=32 -GNUM_BINS=64 -GNUM_SEGMENTS=2
UNIT_SMALL_fitter := -GNUM_LAYERS=4 -GNUM_STRIPS=256 -GNUM_SLOPES=32 -GNUM_BINS=64 -GNUM_SEGMENTS=2 -GLINK_W=16 -GHB_SLOTS=12
UNIT_SMALL_config := -GNUM_LAYERS=4 -GNUM_STRIPS=256 -GNUM_PORTS=2 -GNUM_SLOPES=32 -GNUM_BINS=64
UNIT_SMALL_merge := -GNUM_LAYERS=4 -GNUM_STRIPS=256 -GNUM_PORTS=2
# The fast-command testbench has no build sizes, so its small run takes the shortest orbit
UNIT_SMALL_fcmd := -GORBIT_LENGTH=16
UNIT_SMALL_i2c := -GBUILD=1

$(foreach unit,$(UNIT_NAMES),$(eval $(call UNIT_RULES,$(unit),small,$(UNIT_SMALL_$(unit)))))

# Reference model self-test
test-model:
	@echo "model: self-test"
	$(PYTHON) dv/model/test_model.py

-include dv/tb/top.mk
include syn/synth.mk
include syn/pnr.mk
include syn/gl.mk
include dv/formal/formal.mk

# The top-level builds and their longest runs take the most time, so make
# starts them ahead of the unit tests
test: test-model test-top test-unit
	@echo "test: all passed"

# Line, branch and cover-point coverage of the RTL over the runs of
# make test COVERAGE=1, which must have run first
COVERAGE_DATA := $(foreach unit,$(UNIT_NAMES),$(foreach build,large small,$(foreach seed,$(UNIT_SEEDS),\
                   $(BUILD)/coverage/unit/$(unit)/$(build)/coverage$(seed).dat))) \
                 $(foreach run,$(TOP_CI_TESTS),$(BUILD)/coverage/top_$(word 1,$(call top_words,$(run)))/$(call top_name,$(run))/coverage.dat)

coverage:
	$(PYTHON) scripts/coverage.py --dir $(BUILD)/coverage --exclusions dv/coverage/exclusions.tsv \
	  --plan doc/verification.rst --known-missed dv/coverage/known_missed.tsv --limit 90 $(COVERAGE_DATA)

# Planted faults, applied to copies of the RTL, for units whose tests pass
MUTANT_UNITS := voter collector fitter intake merge hitbuf timer framer counters config secded tmr fcmd i2c watchdog

mutants:
	$(PYTHON) scripts/mutants.py run --build $(BUILD) --jobs $(JOBS) --timeout 2400 --units $(subst $(space),$(comma),$(strip $(MUTANT_UNITS)))

# Rows at their lines, and the count of each status and class
mutants-check:
	$(PYTHON) scripts/mutants.py check

# Equivalence proofs of the planted faults marked equivalent
MUTANT_PROOFS := M22 M40 M44 M49 M64

mutants-prove:
	@for id in $(MUTANT_PROOFS); do $(PYTHON) scripts/mutants.py prove --build $(BUILD) $$id || exit 1; done

clean:
	rm -rf $(BUILD)

# ==============================================================================
# Makefile : lint, tests, elaboration and models of Redondo-DSP
# ==============================================================================

SHELL        := /bin/bash
BUILD        ?= build
SEED         ?= 1
JOBS         ?= $(shell nproc)
VERILATOR    ?= verilator
SLANG        ?= slang
PYTHON       ?= python3

include tools/tools.mk

# ------------------------------------------------------------------------------
# test list
# ------------------------------------------------------------------------------
# Each dv/<unit>/tests.mk adds <unit>/tb_<name> words to TESTS.
TESTS        :=
-include $(wildcard dv/*/tests.mk)
KNOWN_FAIL   := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)

VL_FLAGS     := --binary --timing --assert -j 0 -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -O2 \
                -CFLAGS -O1 +incdir+rtl/include
VL_COV_FLAGS := --coverage-line --coverage-toggle --coverage-user

.PHONY: all lint lint-unit test sim sim4 elab model mutants coverage clean

all: lint test elab

# ------------------------------------------------------------------------------
# one testbench
# ------------------------------------------------------------------------------
# TB=<unit>/tb_<name>; RANDINIT=1 starts the DUT from random state
TBTOP         = $(notdir $(TB))
TBF           = dv/$(TB).f

sim:
	@test -n "$(TB)" || { echo "sim: TB is not set"; exit 2; }
	@mkdir -p $(BUILD)/vl/$(TBTOP)
	$(VERILATOR) $(VL_FLAGS) $(if $(COV),$(VL_COV_FLAGS)) -f $(TBF) --top-module $(TBTOP) \
	  -Mdir $(BUILD)/vl/$(TBTOP) -o V$(TBTOP) > $(BUILD)/vl/$(TBTOP)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/vl/$(TBTOP)/build.log; exit 1; }
	cd $(BUILD)/vl/$(TBTOP) && ./V$(TBTOP) +seed=$(SEED) \
	  $(if $(RANDINIT),+verilator+rand+reset+2 +verilator+seed+$(SEED)) $(PLUSARGS) \
	  > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  test $$rc -eq 0 && grep -q '^TEST PASSED' run.log

sim4:
	@test -n "$(TB)" || { echo "sim4: TB is not set"; exit 2; }
	@mkdir -p $(BUILD)/sim4/$(TBTOP)
	cd $(BUILD)/sim4/$(TBTOP) && ln -sfn $(CURDIR)/rtl rtl && ln -sfn $(CURDIR)/dv dv && \
	  $(if $(RANDINIT),$(call SIM4_RUN_RAND,$(TBF),$(TBTOP),$(SEED),+seed=$(SEED) $(PLUSARGS),$(TBTOP).dut),$(call SIM4_RUN,$(TBF),$(TBTOP),$(SEED),+seed=$(SEED) $(PLUSARGS))) \
	  > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  test $$rc -eq 0 && grep -q '^TEST PASSED' run.log

# ------------------------------------------------------------------------------
# every testbench, both simulators, random start in the four-state one
# ------------------------------------------------------------------------------
test:
	@$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --known "$(KNOWN_FAIL)" $(TESTS)

# ------------------------------------------------------------------------------
# lint
# ------------------------------------------------------------------------------
LINT_BUILDS  := $(shell sed -e 's/\#.*//' rtl/builds.txt 2>/dev/null)

lint-unit:
	@test -n "$(UNIT)" -a -n "$(TOP)" || { echo "lint-unit: UNIT and TOP must be set"; exit 2; }
	$(VERILATOR) --lint-only -Wall +incdir+rtl/include -f rtl/$(UNIT)/$(UNIT).f --top-module $(TOP)
	$(SLANG) --quiet -Irtl/include -f rtl/$(UNIT)/$(UNIT).f --top $(TOP)

lint:
	@test -n "$(LINT_BUILDS)" || { echo "lint: rtl/builds.txt lists no build"; exit 1; }
	@set -e; for b in $(LINT_BUILDS); do \
	  unit=$${b%%:*}; top=$${b##*:}; \
	  echo "lint $$unit ($$top)"; \
	  $(MAKE) --no-print-directory lint-unit UNIT=$$unit TOP=$$top; \
	done

# ------------------------------------------------------------------------------
# structural elaboration of the whole design
# ------------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,rtl/top/top.f,rdn_dsp_top) > $(BUILD)/elab/elab.log 2>&1; rc=$$?; \
	  cat $(BUILD)/elab/elab.log | tail -20; exit $$rc

# ------------------------------------------------------------------------------
# protocol models (outside CI)
# ------------------------------------------------------------------------------
model:
	$(MAKE) -C dv/model

clean:
	rm -rf $(BUILD)

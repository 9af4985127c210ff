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
include tools/pnr.mk

# ------------------------------------------------------------------------------
# test list
# ------------------------------------------------------------------------------
# Each dv/<unit>/tests.mk adds <unit>/tb_<name> words to TESTS.
TESTS        :=
-include $(wildcard dv/*/tests.mk)
# each top-level program is a test of its own
TESTS        += $(TOP_TESTS)
KNOWN_FAIL   := $(shell sed -e 's/\#.*//' dv/known_failures.txt 2>/dev/null)
# self-tests of the assembler, the instruction-set simulator and the
# register header
SELFTESTS    := asm-test iss-test header-test
CC           ?= cc

# compile jobs of one Verilator build, 0 for every core
VL_JOBS      ?= 0
VL_FLAGS      = --binary --timing --assert -j $(VL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
                --x-assign unique --x-initial unique -O2 +incdir+rtl/include \
                -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1
# Verilator puts the coverage table in its slow code, which runs once and is
# compiled without optimization. A top-level table is one function of some
# 17,000 calls that the compiler took over half an hour to optimize.
VL_COV_FLAGS := --coverage-line --coverage-user
# cover points bound into every build, so both simulators compile them
COVER_F      := dv/cover/cover.f

.PHONY: all lint lint-unit test sim sim-build sim-run sim4 elab model mutants coverage clean synth header-test formal \
        pnr pnr-eq pnr-report budgets

all: lint test elab

# ------------------------------------------------------------------------------
# one testbench
# ------------------------------------------------------------------------------
# TB=<unit>/tb_<name>; RANDINIT=1 starts the DUT from random state. A test
# named in BENCHES (<test>=<testbench> words of the tests.mk files) runs on
# the build of that testbench, which its tests.mk tells what to run.
TBTOP         = $(notdir $(TB))
BENCH         = $(or $(patsubst $(TB)=%,%,$(filter $(TB)=%,$(BENCHES))),$(TB))
BENCHTOP      = $(notdir $(BENCH))
TBF           = dv/$(BENCH).f

RUNDIR       ?= $(BUILD)/vl/$(TBTOP)
VL_BIN        = $(abspath $(BUILD))/vl/$(BENCHTOP)/V$(BENCHTOP)

sim: sim-build sim-run

sim-build:
	@test -n "$(TB)" || { echo "sim: TB is not set"; exit 2; }
	@mkdir -p $(BUILD)/vl/$(BENCHTOP)
	$(VERILATOR) $(VL_FLAGS) $(if $(COV),$(VL_COV_FLAGS)) -f $(TBF) -f $(COVER_F) --top-module $(BENCHTOP) \
	  -Mdir $(BUILD)/vl/$(BENCHTOP) -o V$(BENCHTOP) > $(BUILD)/vl/$(BENCHTOP)/build.log 2>&1 \
	  || { tail -40 $(BUILD)/vl/$(BENCHTOP)/build.log; exit 1; }
	@test -x $(VL_BIN) || { echo "sim-build: $(VL_BIN) was not written"; exit 1; }

sim-run:
	@test -x $(VL_BIN) || { echo "sim-run: $(VL_BIN) is not built"; exit 2; }
	@mkdir -p $(RUNDIR)
	cd $(RUNDIR) && $(VL_BIN) +seed=$(SEED) \
	  $(if $(RANDINIT),+verilator+rand+reset+2 +verilator+seed+$(SEED)) $(PLUSARGS) \
	  > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  test $$rc -eq 0 && grep -q '^TEST PASSED' run.log

SIM4_DIR     ?= $(BUILD)/sim4/$(TBTOP)
# FIRST_ERROR=1 ends the run at its first error
SIM4_ARGS     = +seed=$(SEED) $(PLUSARGS) $(if $(FIRST_ERROR),$(SIM4_FIRST_ERROR))

sim4:
	@test -n "$(TB)" || { echo "sim4: TB is not set"; exit 2; }
	@mkdir -p $(SIM4_DIR)
	cd $(SIM4_DIR) && ln -sfn $(CURDIR)/rtl rtl && ln -sfn $(CURDIR)/dv dv && \
	  $(if $(RANDINIT),$(call SIM4_RUN_RAND,$(TBF) -f $(COVER_F),$(BENCHTOP),$(SEED),$(SIM4_ARGS),$(BENCHTOP).dut),$(call SIM4_RUN,$(TBF) -f $(COVER_F),$(BENCHTOP),$(SEED),$(SIM4_ARGS))) \
	  > run.log 2>&1; rc=$$?; tail -5 run.log; \
	  test $$rc -eq 0 && grep -q '^TEST PASSED' run.log

# ------------------------------------------------------------------------------
# every testbench, both simulators, random start in the four-state one
# ------------------------------------------------------------------------------
# Verilator models are built with coverage, and each run leaves its coverage
# data for make coverage.
test:
	@$(PYTHON) scripts/run_tests.py --jobs $(JOBS) --build $(BUILD)/test --known "$(KNOWN_FAIL)" \
	  --selftest "$(SELFTESTS)" --benches "$(BENCHES)" $(TESTS)

# ------------------------------------------------------------------------------
# line and branch coverage of the RTL and the cover points over every test
# ------------------------------------------------------------------------------
# merges the data of make test, running again only what is missing or stale
coverage:
	@$(PYTHON) scripts/coverage.py --jobs $(JOBS) --build $(BUILD)/test --known "$(KNOWN_FAIL)" \
	  --benches "$(BENCHES)" $(TESTS)

# ------------------------------------------------------------------------------
# proofs, each with its time limit
# ------------------------------------------------------------------------------
# every proof runs its tasks on two cores, so the proofs share the cores in
# pairs; their time limits are wall-clock and must not be met by crowding
FORMAL_JOBS   = $(shell echo $$(( $(JOBS) / 2 > 1 ? $(JOBS) / 2 : 1 )))

formal:
	$(MAKE) -C dv/formal -j $(FORMAL_JOBS) --output-sync=target BUILD=$(abspath $(BUILD)) all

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
# RAM macros and the clock-gate cell come from the kit, so their simulation
# models stay black boxes here
BLACKBOXES    = rdn_clk_gate_cell $(basename $(notdir $(wildcard rtl/common/macros/fake*.v)))

elab:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,rtl/top/top.f,rdn_dsp_top,$(BLACKBOXES)) > $(BUILD)/elab/elab.log 2>&1; rc=$$?; \
	  cat $(BUILD)/elab/elab.log | tail -20; exit $$rc

# ------------------------------------------------------------------------------
# one-line RTL faults of the units whose own tests pass
# ------------------------------------------------------------------------------
MUTANT_UNITS ?= $(shell sed -e 's/\#.*//' dv/mutants/units.txt 2>/dev/null)

mutants:
	@test -n "$(MUTANT_UNITS)" || { echo "mutants: dv/mutants/units.txt names no unit"; exit 1; }
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --units $(MUTANT_UNITS)

# ------------------------------------------------------------------------------
# synthesis of the whole design at the slow corner (outside CI)
# ------------------------------------------------------------------------------
include syn/asap7.mk

# instances whose worst path is reported; decode holds no register, so its
# logic is reported with the issue registers that it feeds. Cells of a
# module kept for layout follow its instance after a / and others after a
# dot, so ? stands for either.
SYNTH_UNITS   = u_core[./]* u_core?u_fetch?* u_core?u_issue?* u_core?u_regfile?* \
                u_core?g_mac* u_core?u_divsqrt?* u_core?u_lsu?* \
                u_l2?* u_axi?* u_dmem.* g_tdm* u_dma.* u_ctrl?* u_asrc.*

# the core clock and the serial clocks at the mux outputs, whose paths
# between them the constraints bound
SYNTH_CROSSINGS = clk sclk_master* sclk_slave*

# modules of the layout units, kept whole so that their borders are timed
LAYOUT_MODULES := $(shell sed -e 's/\#.*//' syn/pnr/units.txt | awk 'NF {print $$2}' | sort -u)

synth:
	@test -n "$(SLOW_LIBS)" || { echo "synth: no slow-corner library found under $(ASAP7_LIB)"; exit 1; }
	@test -n "$(MACRO_LIBS)" || { echo "synth: no macro library found under $(ASAP7_LIB)"; exit 1; }
	$(call SYNTH_RUN,rdn_dsp_top,rtl/top/top.f,syn/rdn_dsp_top.sdc,$(BUILD)/synth,$(BLACKBOXES),$(SYNTH_UNITS),$(LAYOUT_MODULES),$(SYNTH_CROSSINGS))

# ------------------------------------------------------------------------------
# port budgets of the layout units from the synthesized design (outside CI)
# ------------------------------------------------------------------------------
# The static timer reads the netlist of make synth, in which the layout units
# are kept as modules, and the times at their ports become one constraint
# file per unit in syn/pnr/budgets, which is committed.
# BUDGET_UNITS limits the files written to the units named, all by default.
STA          ?= sta
BUDGET_DIR    = $(BUILD)/budgets
BUDGET_UNITS ?=

budgets:
	@test -s $(BUILD)/synth/rdn_dsp_top.v || { echo "budgets: run make synth first"; exit 1; }
	@test -s $(BUILD)/synth/wire_load.txt || { echo "budgets: $(BUILD)/synth/wire_load.txt is missing"; exit 1; }
	@mkdir -p $(BUDGET_DIR)
	@rm -f $(BUDGET_DIR)/borders.tsv
	BORDER_NETLIST=$(BUILD)/synth/rdn_dsp_top.v BORDER_TOP=rdn_dsp_top BORDER_SDC=syn/rdn_dsp_top.sdc \
	  BORDER_LIBS="$(SLOW_LIBS) $(MACRO_LIBS)" BORDER_MODULES="$(LAYOUT_MODULES)" \
	  BORDER_WIRE=$$(awk '$$1 == "per_sink" {print $$2}' $(BUILD)/synth/wire_load.txt) \
	  BORDER_OUT=$(BUDGET_DIR)/borders.tsv \
	  $(STA) -no_init -exit scripts/pnr_border_times.tcl > $(BUDGET_DIR)/sta.log 2>&1
	@test -s $(BUDGET_DIR)/borders.tsv || { echo "budgets: the timer wrote no border times"; tail -5 $(BUDGET_DIR)/sta.log; exit 1; }
	$(PYTHON) scripts/pnr_budgets.py --borders $(BUDGET_DIR)/borders.tsv --sdc syn/rdn_dsp_top.sdc \
	  --cuts $(BUDGET_DIR)/cuts $(foreach box,$(MACROS),--blackbox $(box)) \
	  --units syn/pnr/units.txt --out syn/pnr/budgets $(BUDGET_UNITS)

# ------------------------------------------------------------------------------
# layout of one unit at both corners, and its routed netlist against the RTL
# (outside CI)
# ------------------------------------------------------------------------------
# UNIT names a line of syn/pnr/units.txt; PNR_STEPS picks among synth, flow
# and eq
PNR_UNITS    := $(shell sed -e 's/\#.*//' syn/pnr/units.txt | awk 'NF {print $$1}')
PNR_STEPS    ?= synth flow eq
PNR_DIR       = $(BUILD)/pnr

pnr:
	@test -n "$(UNIT)" || { echo "pnr: UNIT is not set, one of: $(PNR_UNITS)"; exit 2; }
	@test -n "$(SLOW_LIBS)" || { echo "pnr: no slow-corner library found under $(ASAP7_LIB)"; exit 1; }
	$(call PNR_RUN,$(UNIT),$(PNR_DIR)/$(UNIT),$(PNR_STEPS))
	$(PYTHON) scripts/pnr_report.py --build $(PNR_DIR) $(UNIT)

pnr-eq:
	@test -n "$(UNIT)" || { echo "pnr-eq: UNIT is not set"; exit 2; }
	$(call PNR_RUN,$(UNIT),$(PNR_DIR)/$(UNIT),eq)

# table of every unit that has been laid out
pnr-report:
	$(PYTHON) scripts/pnr_report.py --build $(PNR_DIR) $(PNR_UNITS)

# ------------------------------------------------------------------------------
# protocol models (outside CI)
# ------------------------------------------------------------------------------
model:
	$(MAKE) -C dv/model

header-test:
	$(CC) -std=c99 -Wall -Wextra -Werror -fsyntax-only -Isw/include sw/test/test_regs.c

clean:
	rm -rf $(BUILD)

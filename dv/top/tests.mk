# ==============================================================================
# tests.mk : top-level programs, assembler and ISS self-tests
# ==============================================================================

TOP_CASE_DIR  := dv/tests/cases
TOP_PROG_DIR  := $(BUILD)/progs
# audio_* programs belong to the end-to-end audio testbench
TOP_CASES     := $(filter-out audio_%,$(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/*.s)))))
RANDPROG_SEEDS ?= 1 2 3 4 5 6 7 8
RANDDIV_SEEDS  ?= 101 102
RANDEXT_SEEDS  ?= 201 202 203 204
TOP_SIM       ?= sim

# each case runs in tb_top with its own image; extra plusargs sit on a
# "// plusargs:" line of the source
top_plusargs   = $(shell sed -n 's@^// *plusargs: *@@p' $(TOP_CASE_DIR)/$(1).s 2>/dev/null)

.PHONY: top-progs sim-top top-tests dv-selftest asm-test iss-test

# ------------------------------------------------------------------------------
# programs
# ------------------------------------------------------------------------------
$(TOP_PROG_DIR)/%.hex: $(TOP_CASE_DIR)/%.s dv/asm/rdn_asm.py
	@mkdir -p $(TOP_PROG_DIR)
	$(PYTHON) dv/asm/rdn_asm.py $< -o $@ -d $(TOP_PROG_DIR)/$*.data.hex -l $(TOP_PROG_DIR)/$*.lst

$(TOP_PROG_DIR)/rand_%.s: dv/asm/rdn_randprog.py
	@mkdir -p $(TOP_PROG_DIR)
	$(PYTHON) dv/asm/rdn_randprog.py --seed $* -o $@

$(TOP_PROG_DIR)/rand_div_%.s: dv/asm/rdn_randprog.py
	@mkdir -p $(TOP_PROG_DIR)
	$(PYTHON) dv/asm/rdn_randprog.py --divides --seed $* -o $@

$(TOP_PROG_DIR)/rand_ext_%.s: dv/asm/rdn_randprog.py
	@mkdir -p $(TOP_PROG_DIR)
	$(PYTHON) dv/asm/rdn_randprog.py --extended --divides --seed $* -o $@

$(TOP_PROG_DIR)/rand%.hex: $(TOP_PROG_DIR)/rand%.s dv/asm/rdn_asm.py
	$(PYTHON) dv/asm/rdn_asm.py -I $(TOP_CASE_DIR) $< -o $@ -d $(TOP_PROG_DIR)/rand$*.data.hex -l $(TOP_PROG_DIR)/rand$*.lst

.PRECIOUS: $(TOP_PROG_DIR)/rand_%.s $(TOP_PROG_DIR)/rand_div_%.s $(TOP_PROG_DIR)/rand_ext_%.s

TOP_ALL       := $(TOP_CASES) $(addprefix rand_,$(RANDPROG_SEEDS)) $(addprefix rand_div_,$(RANDDIV_SEEDS)) \
                 $(addprefix rand_ext_,$(RANDEXT_SEEDS))

# one word per program, for a runner that maps top/tb_top:<case> to sim-top
TOP_TESTS     := $(addprefix top/tb_top:,$(TOP_ALL))

top-progs: $(addprefix $(TOP_PROG_DIR)/,$(addsuffix .hex,$(TOP_ALL)))

# ------------------------------------------------------------------------------
# one program: make sim-top CASE=<name> [TOP_SIM=sim4] [RANDINIT=1]
# ------------------------------------------------------------------------------
sim-top: $(TOP_PROG_DIR)/$(CASE).hex
	@test -n "$(CASE)" || { echo "sim-top: CASE is not set"; exit 2; }
	$(MAKE) --no-print-directory $(TOP_SIM) TB=top/tb_top \
	  PLUSARGS="+prog=$(abspath $(TOP_PROG_DIR))/$(CASE).hex +data=$(abspath $(TOP_PROG_DIR))/$(CASE).data.hex $(call top_plusargs,$(CASE)) $(PLUSARGS)"

# every program in both simulators, and from a random start in the four-state one
top-tests: top-progs
	@set -e; for c in $(TOP_ALL); do \
	  for s in sim sim4; do \
	    echo "top $$c ($$s)"; \
	    $(MAKE) --no-print-directory sim-top CASE=$$c TOP_SIM=$$s; \
	  done; \
	  echo "top $$c (sim4, random start)"; \
	  $(MAKE) --no-print-directory sim-top CASE=$$c TOP_SIM=sim4 RANDINIT=1; \
	done

# ------------------------------------------------------------------------------
# assembler and ISS self-tests
# ------------------------------------------------------------------------------
asm-test:
	$(PYTHON) dv/asm/test_asm.py

iss-test:
	ISS_BUILD=$(abspath $(BUILD))/iss $(PYTHON) dv/iss/test_iss.py

dv-selftest: asm-test iss-test

# ==============================================================================
# tests.mk : top-level programs, assembler and ISS self-tests
# ==============================================================================

TOP_CASE_DIR  := dv/tests/cases
TOP_PROG_DIR  := $(BUILD)/progs
# audio_* and system_* programs belong to their own testbenches
TOP_CASES     := $(filter-out audio_% system_%,$(sort $(basename $(notdir $(wildcard $(TOP_CASE_DIR)/*.s)))))
RANDPROG_SEEDS ?= 1 2 3 4 5 6 7 8
RANDDIV_SEEDS  ?= 101 102
RANDEXT_SEEDS  ?= 201 202 203 204
# error injection programs: a few seeds here, the rest in the campaign
INJECT_SEEDS   ?= 1 2
# the same programs with injections at random cycles as well
INJECT_CYCLE_SEEDS ?= 1
INJECT_PASSES  ?= 30
CAMPAIGN_SEEDS ?= $(shell seq 1 40)
CAMPAIGN_CYCLE_SEEDS ?= $(shell seq 1 40)
TOP_SIM       ?= sim

# each case runs in tb_top with its own image; extra plusargs sit on a
# "// plusargs:" line of the source, written or generated
top_plusargs   = $(shell cat $(wildcard $(TOP_CASE_DIR)/$(1).s $(TOP_PROG_DIR)/$(1).s) /dev/null | sed -n 's@^// *plusargs: *@@p')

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

$(TOP_PROG_DIR)/inj_%.s: dv/asm/rdn_injprog.py dv/asm/rdn_randprog.py
	@mkdir -p $(TOP_PROG_DIR)
	$(PYTHON) dv/asm/rdn_injprog.py --seed $* --passes $(INJECT_PASSES) -o $@

$(TOP_PROG_DIR)/inj_%.hex: $(TOP_PROG_DIR)/inj_%.s dv/asm/rdn_asm.py
	$(PYTHON) dv/asm/rdn_asm.py -I $(TOP_CASE_DIR) $< -o $@ -d $(TOP_PROG_DIR)/inj_$*.data.hex -l $(TOP_PROG_DIR)/inj_$*.lst

$(TOP_PROG_DIR)/injc_%.s: $(TOP_PROG_DIR)/inj_%.s
	{ echo "// plusargs: +random_cycles"; cat $<; } > $@

$(TOP_PROG_DIR)/injc_%.hex: $(TOP_PROG_DIR)/injc_%.s dv/asm/rdn_asm.py
	$(PYTHON) dv/asm/rdn_asm.py -I $(TOP_CASE_DIR) $< -o $@ -d $(TOP_PROG_DIR)/injc_$*.data.hex -l $(TOP_PROG_DIR)/injc_$*.lst

$(TOP_PROG_DIR)/rand%.hex: $(TOP_PROG_DIR)/rand%.s dv/asm/rdn_asm.py
	$(PYTHON) dv/asm/rdn_asm.py -I $(TOP_CASE_DIR) $< -o $@ -d $(TOP_PROG_DIR)/rand$*.data.hex -l $(TOP_PROG_DIR)/rand$*.lst

# the flush programs are generated and committed; make top-flush-progs writes
# them again after a change of dv/asm/rdn_flushgen.py
FLUSH_PROGS   := flush_reti flush_loopreg flush_exception flush_irq flush_tail divide_handler

.PHONY: top-flush-progs
top-flush-progs:
	@for p in $(FLUSH_PROGS); do $(PYTHON) dv/asm/rdn_flushgen.py $$p -o $(TOP_CASE_DIR)/$$p.s || exit 1; done

.PRECIOUS: $(TOP_PROG_DIR)/rand_%.s $(TOP_PROG_DIR)/rand_div_%.s $(TOP_PROG_DIR)/rand_ext_%.s $(TOP_PROG_DIR)/inj_%.s \
           $(TOP_PROG_DIR)/injc_%.s

TOP_ALL       := $(TOP_CASES) $(addprefix rand_,$(RANDPROG_SEEDS)) $(addprefix rand_div_,$(RANDDIV_SEEDS)) \
                 $(addprefix rand_ext_,$(RANDEXT_SEEDS)) $(addprefix inj_,$(INJECT_SEEDS)) \
                 $(addprefix injc_,$(INJECT_CYCLE_SEEDS))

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

# ------------------------------------------------------------------------------
# error injection campaign: directed programs, CAMPAIGN_SEEDS random ones at
# marks and CAMPAIGN_CYCLE_SEEDS at marks and random cycles,
# in Verilator and in the four-state simulator
# ------------------------------------------------------------------------------
.PHONY: campaign
campaign:
	$(PYTHON) scripts/campaign.py --build $(BUILD) --jobs $(JOBS) --seeds "$(CAMPAIGN_SEEDS)" \
	  --cycle-seeds "$(CAMPAIGN_CYCLE_SEEDS)" \
	  --output $(BUILD)/campaign/summary.txt

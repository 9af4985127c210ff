# ==============================================================================
# tests.mk : top-level audio tests under faults and resets
# ==============================================================================

SYSTEM_TESTS  := faults reset rst soft

SOFT_PROGRAM  := system_soft_reset
SOFT_HEX       = $(abspath $(BUILD)/system_progs/$(SOFT_PROGRAM).hex)

$(BUILD)/system_progs/%.hex: dv/tests/cases/%.s dv/asm/rdn_asm.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/asm/rdn_asm.py -I dv/tests/cases $< -o $@ -d $(basename $@).data.hex -l $(basename $@).lst

# the soft reset testbench finds its program by plusarg
ifeq ($(TB),system/tb_system_soft)
sim-build sim-run sim4: $(BUILD)/system_progs/$(SOFT_PROGRAM).hex
override PLUSARGS += +prog=$(SOFT_HEX)
endif

# frame FIFO parity on every port, for the error source cover points
SYSTEM_TESTS  += parity

# port resets on the DMA endpoints, DMA error events that meet, stored-sample
# errors corrected or muted
SYSTEM_TESTS  += hang cut errmeet secded

# DMA TX channel on a converter group sink, closed while the group has no
# active channel
SYSTEM_TESTS  += group

# reset values and reserved bits of every register in the map
SYSTEM_TESTS  += regs

# rings of one descriptor on RX, TX and copy channels; rst_n alone on a
# master port in both directions
SYSTEM_TESTS  += ring rstalone

# ENABLE of RX, TX and copy channels cleared and set while a descriptor is
# held; PERIOD of a master port after each port reset
SYSTEM_TESTS  += enable period

# slave ports whose bit clock starts after reset, from several power-up
# states; Verilator runs these from a random start too
BCLK_SEEDS    ?= 1 2 3 4
SYSTEM_TESTS  += $(addprefix bclk_,$(BCLK_SEEDS))

ifneq ($(filter $(addprefix system/tb_system_bclk_,$(BCLK_SEEDS)),$(TB)),)
override SEED     := $(patsubst system/tb_system_bclk_%,%,$(TB))
override PLUSARGS += +test=tb_system_bclk
sim-run: override RANDINIT := 1
endif

# one build of tb_system for all, each test chosen by plusarg
TESTS         += $(addprefix system/tb_system_,$(SYSTEM_TESTS))
BENCHES       += $(foreach name,$(SYSTEM_TESTS),system/tb_system_$(name)=system/tb_system)

ifneq ($(filter $(addprefix system/tb_system_,$(filter-out bclk_%,$(SYSTEM_TESTS))),$(TB)),)
override PLUSARGS += +test=$(notdir $(TB))
endif

# TDM ports after power-up from random states, with the reset order, the
# port roles and formats drawn from the seed; a test per seed, each from a
# random start in Verilator too
POWER_SEEDS   ?= 1 2 3 4 5 6 7 8 21 33 41 52
TESTS         += $(addprefix system/tb_power_,$(POWER_SEEDS))
BENCHES       += $(foreach s,$(POWER_SEEDS),system/tb_power_$(s)=system/tb_power)

ifneq ($(filter $(addprefix system/tb_power_,$(POWER_SEEDS)),$(TB)),)
override SEED     := $(patsubst system/tb_power_%,%,$(TB))
sim-run: override RANDINIT := 1
endif

# a longer seed list, run by hand after make sim-build TB=system/tb_power:
# make power-loop BUILD=... POWER_LOOP="..." [POWER_SIM=sim4 RANDINIT=1]
# prints one line per failing seed and a count
POWER_LOOP    ?= $(shell seq 1 200)
POWER_SIM     ?= sim-run

.PHONY: power-loop
power-loop:
	@passed=0; failed=0; for s in $(strip $(POWER_LOOP)); do \
	  if $(MAKE) --no-print-directory $(POWER_SIM) TB=system/tb_power_$$s POWER_SEEDS=$$s \
	       RUNDIR=$(BUILD)/power/$$s SIM4_DIR=$(BUILD)/power4/$$s > /dev/null 2>&1; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); echo "seed $$s failed"; \
	  fi; \
	done; echo "power-loop: $$passed passed, $$failed failed"

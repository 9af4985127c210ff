# =============================================================================
# Makefile : SymbiYosys proofs
# =============================================================================

SBY     ?= sby
BUILD   ?= $(abspath ../../build)
OUT     := $(BUILD)/formal

# Yosys's abc stalls when TMPDIR is a long path, so keep it short.
export TMPDIR := /tmp

# -----------------------------------------------------------------------------
# Proofs and the tasks that CI runs
# -----------------------------------------------------------------------------
L1_LOCK_TASKS ?= prove bmc cover
L2_FILL_TASKS ?= prove bmc cover
FIFO_PROOFS   := $(basename $(notdir $(wildcard fifo/*.sby)))

PROOFS := l1_lock l2_fill $(if $(FIFO_PROOFS),fifo)

.PHONY: all $(PROOFS)

all: $(PROOFS)

l1_lock:
	cd l1_lock && $(SBY) -f --prefix $(OUT)/l1_lock l1_lock.sby $(L1_LOCK_TASKS)

l2_fill:
	cd l2_fill && $(SBY) -f --prefix $(OUT)/l2_fill l2_fill.sby $(L2_FILL_TASKS)

fifo:
	@set -e; for proof in $(FIFO_PROOFS); do \
	  (cd fifo && $(SBY) -f --prefix $(OUT)/fifo_$$proof $$proof.sby); \
	done

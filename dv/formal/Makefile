# =============================================================================
# Makefile : SymbiYosys proofs
# =============================================================================

SBY      ?= sby
SBY_JOBS ?= 2
BUILD    ?= $(abspath ../../build)
OUT      := $(BUILD)/formal

# Yosys's abc stalls when TMPDIR is a long path, so keep it short.
export TMPDIR := /tmp

# -----------------------------------------------------------------------------
# Proofs and their tasks
# -----------------------------------------------------------------------------
# Every task has a time limit in its .sby file, and sby exits nonzero on a
# failure, a time-out or an undecided proof, which stops make.
PROOFS        := l1_lock l2_fill fifo slotmap

l1_lock_TASKS ?= prove prove_refill cover
l2_fill_TASKS ?= prove_mshr prove_answer prove_request prove_progress prove_read cover
fifo_TASKS    ?= prove cover
slotmap_TASKS ?= prove cover

.PHONY: all $(PROOFS)

all: $(PROOFS)

$(PROOFS):
	@mkdir -p $(OUT)
	cd $@ && start=$$(date +%s); \
	  $(SBY) -j $(SBY_JOBS) -f --prefix $(OUT)/$@ $@.sby $($@_TASKS); rc=$$?; \
	  echo "$@: sby exit $$rc after $$(( $$(date +%s) - start )) s"; exit $$rc

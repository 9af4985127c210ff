# ==============================================================================
# tests.mk : converter end to end through ports, DMA and data memory
# ==============================================================================

TESTS            += asrc_top/tb_asrc_top

ASRC_TOP_PROGRAM ?= audio_asrc
ASRC_TOP_HEX      = $(abspath $(BUILD)/asrc_top_progs/$(ASRC_TOP_PROGRAM).hex)
ASRC_TOP_REPLAY  := $(abspath dv/asrc_top/asrc_replay.py)

.PHONY: asrc-top-long

$(BUILD)/asrc_top_progs/%.hex: dv/tests/cases/%.s dv/tests/cases/audio_asrc.inc dv/asm/rdn_asm.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/asm/rdn_asm.py $< -o $@ -d $(basename $@).data.hex -l $(basename $@).lst

# the testbench finds its program and the model replay by plusarg
ifeq ($(TB),asrc_top/tb_asrc_top)
sim-build sim-run sim4: $(BUILD)/asrc_top_progs/$(ASRC_TOP_PROGRAM).hex
override PLUSARGS += +prog=$(ASRC_TOP_HEX) +replay=$(ASRC_TOP_REPLAY) +python=$(PYTHON)
endif

# a run of 1,000 output frames a port, outside make test
asrc-top-long:
	$(MAKE) --no-print-directory sim TB=asrc_top/tb_asrc_top ASRC_TOP_PROGRAM=audio_asrc_long \
	  PLUSARGS="+timeout=9000000 +min_sound=2500"

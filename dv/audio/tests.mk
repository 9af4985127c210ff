# ==============================================================================
# tests.mk : end-to-end audio test and its program
# ==============================================================================

TESTS         += audio/tb_audio

AUDIO_PROGRAM := audio_fir
AUDIO_HEX      = $(abspath $(BUILD)/audio_progs/$(AUDIO_PROGRAM).hex)

$(BUILD)/audio_progs/%.hex: dv/tests/cases/%.s dv/asm/rdn_asm.py
	@mkdir -p $(dir $@)
	$(PYTHON) dv/asm/rdn_asm.py $< -o $@ -d $(basename $@).data.hex -l $(basename $@).lst

# the testbench finds its program by plusarg, in every simulator
ifeq ($(TB),audio/tb_audio)
sim-build sim-run sim4: $(BUILD)/audio_progs/$(AUDIO_PROGRAM).hex
override PLUSARGS += +prog=$(AUDIO_HEX)
endif

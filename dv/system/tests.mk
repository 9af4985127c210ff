# ==============================================================================
# tests.mk : top-level audio tests under faults and resets
# ==============================================================================

TESTS         += system/tb_system_faults system/tb_system_reset system/tb_system_rst system/tb_system_soft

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
TESTS         += system/tb_system_parity

# port resets on the DMA endpoints, DMA error events that meet, stored-sample
# errors corrected or muted
TESTS         += system/tb_system_hang system/tb_system_cut system/tb_system_errmeet system/tb_system_secded

# DMA TX channel on a converter group sink, closed while the group has no
# active channel
TESTS         += system/tb_system_group

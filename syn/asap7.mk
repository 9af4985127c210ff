# =============================================================================
# asap7.mk : ASAP7 slow-corner libraries and macros for synthesis
# =============================================================================
ASAP7_DIR   ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB   := $(ASAP7_DIR)/lib/NLDM
SLOW_LIBS   := $(foreach g,AO INVBUF OA SEQ SIMPLE,$(wildcard $(ASAP7_LIB)/asap7sc7p5t_$(g)_RVT_SS_nldm_2*.lib*))

# every macro that has a simulation model in rtl/common/macros
MACROS      := $(basename $(notdir $(wildcard rtl/common/macros/fake*.v)))
MACRO_LIBS  := $(foreach m,$(MACROS),$(wildcard $(ASAP7_LIB)/$(m).lib))
DONT_USE    := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

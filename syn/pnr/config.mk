# =============================================================================
# config.mk : layout settings of every unit
# =============================================================================
# DESIGN_NAME and DESIGN_NICKNAME name the unit on the make command line,
# and the netlist comes from synthesis through SYNTH_NETLIST_FILES.

export PLATFORM         = asap7
export SDC_FILE         = $(dir $(DESIGN_CONFIG))unit.sdc

# corners
export CORNER           = WC
export CORNERS          = WC BC

# every RAM macro of the design, each with one Liberty model for both corners
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                          $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
                          $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
                          $(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                          $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                          $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Top-level output pins must hold for a tenth of the period, which takes
# delay cells on every path to them, so the core is left with room for them.
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.60

# Units inside the core have thousands of port bits on a small die, so pins
# take every track on two layers each way.
export PLACE_PINS_ARGS  = -min_distance 1 -min_distance_in_tracks
export IO_PLACER_H      = M4 M6
export IO_PLACER_V      = M5 M7

# Hold is repaired to 20 ps over the need, because the slack after
# extraction moves by about that much from the estimate that repair uses.
export HOLD_SLACK_MARGIN = 20

# hold repair after the clock tree, and per-corner slack and routing
# figures after the final report
export POST_CTS_TCL          = $(dir $(DESIGN_CONFIG))cts_hold.tcl
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final_corners.tcl

# settings of single units, where a unit has its own
-include $(dir $(DESIGN_CONFIG))units/$(DESIGN_NICKNAME).mk

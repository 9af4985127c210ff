# ==============================================================================
# pnr.mk : commands of the layout flow and its equivalence check
# ==============================================================================

FLOW_HOME     ?= /opt/orfs/flow
PNR_CORES     ?= 3
EQUIV_BUDGET  ?= 1800

# Units checked from two cycles of synchronous reset (rst_n = 0) on. From
# any power-up state the multiplier cones of the converter lane are left
# undecided, because no relation between the registers of the two netlists
# is found.
EQUIV_RESET_UNITS ?= asrc_lane

# one unit of syn/pnr/units.txt: $(1) unit, $(2) output folder, $(3) steps
PNR_RUN        = FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(PNR_CORES) EQUIV_BUDGET=$(EQUIV_BUDGET) \
                 EQUIV_RESET_UNITS="$(EQUIV_RESET_UNITS)" \
                 SYNTH=$(SYNTH) ROUTER=$(ROUTER) EQUIV=$(EQUIV) \
                 SLOW_LIBS="$(SLOW_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" DONT_USE="$(DONT_USE)" \
                 BLACKBOXES="$(MACROS)" tools/pnr.sh $(1) $(2) "$(3)"

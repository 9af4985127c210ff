# ==============================================================================
# tools.mk : commands of the simulator, synthesis and equivalence tools
# ==============================================================================

SIM4          ?= poppy
SYNTH         ?= gatesyn
ROUTER        ?= laypnr
EQUIV         ?= eqcheck

# four-state run: $(1) file list, $(2) top, $(3) seed, $(4) plusargs
SIM4_RUN       = $(SIM4) sim -f $(1) --top $(2) --seed $(3) $(4)
# random two-state start of the design under test: $(5) scope of the DUT
SIM4_RUN_RAND  = $(SIM4) sim -f $(1) --top $(2) --seed $(3) --two-state=random:$(3) --two-state-scope $(5) $(4)
# the first error ends a four-state run, as it does in Verilator
SIM4_FIRST_ERROR = --stop-after-errors 1

# structural checks of the whole design: latches, loops, undriven and
# multiply driven nets
# $(1) file list, $(2) top, $(3) modules kept as black boxes (macros)
ELAB_RUN       = $(SYNTH) lint --top $(2) --rules chip --no-latches $(foreach m,$(3),--blackbox $(m)) -f $(1)

TOOL_VERSIONS  = $(SIM4) --version; $(SYNTH) --version; $(ROUTER) -version; $(EQUIV) --version

# synthesis: $(1) top, $(2) file list, $(3) constraints, $(4) output folder,
# $(5) black boxes, $(6) instance patterns of the units timed apart, $(7)
# modules kept whole for layout, $(8) one clock and the clocks whose
# crossings with it are reported
SYNTH_RUN      = tools/synth.sh $(1) $(2) $(3) $(4) "$(SLOW_LIBS)" "$(MACRO_LIBS)" "$(DONT_USE)" "$(5)" "$(6)" "$(7)" "$(8)"

# netlist run from X with the kit's cell models, without timing
# $(1) file lists, $(2) top, $(3) seed, $(4) plusargs
GATE_THREADS  ?= 2
GATE_SIM_RUN   = $(SIM4) sim -nospecify --threads $(GATE_THREADS) $(foreach f,$(1),-f $(f)) --top $(2) --seed $(3) $(4)

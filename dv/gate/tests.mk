# ==============================================================================
# tests.mk : gate-level runs of the synthesized netlist (outside CI)
# ==============================================================================

GATE_NETLIST  = $(BUILD)/synth/rdn_dsp_top.v
GATE_CELLS    = $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_DIR      = $(BUILD)/gate
GATE_PROGRAM ?= fir64
GATE_HEX      = $(BUILD)/progs/$(GATE_PROGRAM).hex
GATE_RTL     := $(sort $(wildcard rtl/*/*.v rtl/include/*.vh rtl/common/macros/*.v)) syn/rdn_dsp_top.sdc

.PHONY: gate gate-fir gate-reset

gate: gate-fir gate-reset

# the netlist of make synth, made again when the RTL is newer
$(GATE_NETLIST): $(GATE_RTL)
	$(MAKE) --no-print-directory synth BUILD=$(BUILD)

# netlist, cell models and macro models, without timing
$(GATE_DIR)/netlist.f: $(GATE_NETLIST)
	@test -n "$(GATE_CELLS)" || { echo "gate: no cell models under $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ echo "+incdir+rtl/include"; echo "$(abspath $(GATE_NETLIST))"; \
	  for cell in $(GATE_CELLS); do echo "$$cell"; done; \
	  echo "-f rtl/common/macros.f"; echo "rtl/common/rdn_clk_gate_cell.v"; } > $@

# $(1) test, $(2) plusargs
define GATE_TEST
	@mkdir -p $(GATE_DIR)/$(1)
	cd $(GATE_DIR)/$(1) && ln -sfn $(CURDIR)/rtl rtl && ln -sfn $(CURDIR)/dv dv && \
	  start=$$(date +%s); \
	  $(call GATE_SIM_RUN,$(abspath $(GATE_DIR))/netlist.f dv/gate/$(2).f,$(1),$(SEED),$(3)) \
	  > run.log 2>&1; rc=$$?; tail -8 run.log; \
	  echo "$(1): exit $$rc after $$(( $$(date +%s) - start )) s, log in $(GATE_DIR)/$(1)/run.log"; \
	  test $$rc -eq 0 && grep -q '^TEST PASSED' run.log
endef

gate-reset: $(GATE_DIR)/netlist.f
	$(call GATE_TEST,tb_gate_reset,gate_reset_tb,)

gate-fir: $(GATE_DIR)/netlist.f $(GATE_HEX)
	$(call GATE_TEST,tb_gate_fir,gate_fir_tb,+prog=$(abspath $(GATE_HEX)) $(PLUSARGS))

# the same testbenches on the RTL, through make sim4
ifeq ($(TB),gate/tb_gate_fir)
sim-build sim-run sim4: $(GATE_HEX)
override PLUSARGS += +prog=$(abspath $(GATE_HEX))
endif

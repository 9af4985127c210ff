# =============================================================================
# tests.mk : converter testbenches, their stimulus and the measurements
# =============================================================================

TESTS         += asrc/tb_asrc asrc/tb_asrc_ratios asrc/tb_asrc_random asrc/tb_asrc_full
TESTS         += asrc/tb_asrc_switch asrc/tb_asrc_band asrc/tb_asrc_gen
TESTS         += asrc/tb_asrc_smoke asrc/tb_asrc_form asrc/tb_asrc_edge asrc/tb_asrc_lock asrc/tb_asrc_evt
TESTS         += asrc/tb_asrc_rules asrc/tb_asrc_edc asrc/tb_asrc_loss asrc/tb_asrc_fsync asrc/tb_asrc_offer
TESTS         += asrc/tb_asrc_mark asrc/tb_asrc_hist asrc/tb_asrc_burst asrc/tb_asrc_onset asrc/tb_asrc_hbmark
TESTS         += asrc/tb_asrc_reen

# Tests that differ only in their script run on one build of tb_asrc.
ASRC_SCRIPT_TB = tb_asrc_ratios tb_asrc_random tb_asrc_full tb_asrc_switch tb_asrc_band tb_asrc_gen \
                 tb_asrc_thdn tb_asrc_relock tb_asrc_edge tb_asrc_lock tb_asrc_evt \
                 tb_asrc_loss tb_asrc_fsync tb_asrc_offer tb_asrc_mark tb_asrc_hist \
                 tb_asrc_onset tb_asrc_hbmark tb_asrc_reen
BENCHES       += $(foreach name,$(ASRC_SCRIPT_TB),asrc/$(name)=asrc/tb_asrc)

# testbenches run against the model, and the measurement ones
ASRC_MODEL_TB  = tb_asrc tb_asrc_ratios tb_asrc_random tb_asrc_full tb_asrc_switch \
                 tb_asrc_band tb_asrc_gen tb_asrc_thdn tb_asrc_relock \
                 tb_asrc_edge tb_asrc_lock tb_asrc_evt tb_asrc_edc tb_asrc_loss \
                 tb_asrc_fsync tb_asrc_offer tb_asrc_mark tb_asrc_hist \
                 tb_asrc_burst tb_asrc_onset tb_asrc_hbmark tb_asrc_reen

# tb_asrc_edc adds its single flips to the script of tb_asrc
ASRC_SEED     ?= 1
ASRC_GEN       = dv/asrc/asrc_stim.py dv/asrc/asrc_model.py scripts/asrc_coef.py
ASRC_SCRIPT    = $(patsubst tb_asrc_edc,tb_asrc,$(notdir $(TB)))
ASRC_STIM      = $(abspath $(BUILD)/asrc_stim/$(ASRC_SCRIPT)_$(ASRC_SEED))

# the model writes the script and the expected results before the run
$(BUILD)/asrc_stim/%/script.hex: $(ASRC_GEN)
	@mkdir -p $(dir $@)
	$(PYTHON) dv/asrc/asrc_stim.py $(shell echo $* | sed -e 's/_[0-9]*$$//') $(dir $@) \
	  --seed $(ASRC_SEED) $(if $(ASRC_LENGTH),--length $(ASRC_LENGTH))

ifneq ($(filter $(addprefix asrc/,$(ASRC_MODEL_TB)),$(TB)),)
sim-run sim4: $(BUILD)/asrc_stim/$(ASRC_SCRIPT)_$(ASRC_SEED)/script.hex
override PLUSARGS += +stim=$(ASRC_STIM)
endif

# ------------------------------------------------------------------------------
# THD+N, relock and lane load of the converter (outside CI)
# ------------------------------------------------------------------------------
# The measurement testbench is built without assertions and cover points and
# with full optimization, because its runs last tens of millions of cycles.
ASRC_MEASURE_DIR  = $(BUILD)/asrc_measure
ASRC_MEASURE_BIN  = $(ASRC_MEASURE_DIR)/vl/Vtb_asrc_thdn
ASRC_MEASURE_JOBS ?= 3
ASRC_MEASURE_VL   = --binary --timing -j $(VL_JOBS) -Wno-fatal -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique -O3 +incdir+rtl/include \
                    -MAKEFLAGS OPT_FAST=-O3 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O2

.PHONY: asrc-measure asrc-measure-build

asrc-measure-build:
	@mkdir -p $(ASRC_MEASURE_DIR)/vl
	$(VERILATOR) $(ASRC_MEASURE_VL) -f dv/asrc/tb_asrc_thdn.f --top-module tb_asrc_thdn \
	  -Mdir $(ASRC_MEASURE_DIR)/vl -o Vtb_asrc_thdn > $(ASRC_MEASURE_DIR)/vl/build.log 2>&1 \
	  || { tail -40 $(ASRC_MEASURE_DIR)/vl/build.log; exit 1; }

asrc-measure: asrc-measure-build
	$(PYTHON) dv/asrc/asrc_measure.py --build $(abspath $(BUILD)) --binary $(abspath $(ASRC_MEASURE_BIN)) \
	  --jobs $(ASRC_MEASURE_JOBS)

# ------------------------------------------------------------------------------
# 1 kHz THD+N over crystal offsets, on the model, RTL matched at the worst
# ------------------------------------------------------------------------------
ASRC_SWEEP_DIR  = $(BUILD)/asrc_sweep
ASRC_SWEEP_JOBS ?= 3

.PHONY: asrc-sweep

asrc-sweep: asrc-measure-build
	@mkdir -p $(ASRC_SWEEP_DIR)
	$(PYTHON) dv/asrc/asrc_sweep.py --jobs $(ASRC_SWEEP_JOBS) --binary $(abspath $(ASRC_MEASURE_BIN)) \
	  --build $(abspath $(ASRC_SWEEP_DIR)) --output $(ASRC_SWEEP_DIR)/points.txt \
	  | tee $(ASRC_SWEEP_DIR)/summary.txt; exit $${PIPESTATUS[0]}

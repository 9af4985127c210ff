# =============================================================================
# tests.mk : TDM port testbenches
# =============================================================================
TESTS += tdm/tb_tdm_port tdm/tb_tdm_bclk_late

# The power-up test starts from a random state in both simulators, also in
# the runs of make test that start from reset. Each seed of the list is a
# test of its own on one build, and its name gives the seed.
TDM_POWERUP_SEEDS := 2 3 4 5 6 7 8 9 10 11 12 13 14 15 16
TESTS   += tdm/tb_tdm_powerup $(foreach seed,$(TDM_POWERUP_SEEDS),tdm/tb_tdm_powerup_$(seed))
BENCHES += $(foreach seed,$(TDM_POWERUP_SEEDS),tdm/tb_tdm_powerup_$(seed)=tdm/tb_tdm_powerup)

ifneq ($(filter tdm/tb_tdm_powerup%,$(TB)),)
override SEED := $(or $(patsubst tb_tdm_powerup_%,%,$(filter tb_tdm_powerup_%,$(notdir $(TB)))),$(SEED))
override RANDINIT := 1
endif

# =============================================================================
# tests.mk : fetch unit testbenches
# =============================================================================
TESTS += fetch/tb_fetch
TESTS += fetch/tb_fetch_loop_end
TESTS += fetch/tb_l1_race
TESTS += fetch/tb_l1_replace
TESTS += fetch/tb_l1_wrong_path
TESTS += fetch/tb_l1_meet
TESTS += fetch/tb_l1_order

TESTS += core/tb_core

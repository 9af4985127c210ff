+incdir+rtl/include
rtl/common/rdn_ram_sp.v
rtl/common/rdn_ram_1r1w.v
rtl/common/rdn_secded_enc.v
rtl/common/rdn_secded7_enc.v
rtl/common/rdn_secded7_dec.v
rtl/common/rdn_secded_dec.v
rtl/common/rdn_parity.v
rtl/common/rdn_sync.v
rtl/common/rdn_pulse_sync.v
rtl/common/rdn_reset_sync.v
rtl/common/rdn_clk_mux.v
rtl/common/rdn_clk_gate.v
rtl/common/rdn_clk_gate_cell.v
-f rtl/common/macros.f

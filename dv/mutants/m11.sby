# =============================================================================
# m11.sby : equivalence proof of TDM fault m11
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged core under gold/. Under rst_n the fault keeps the flush flag only
# while the acknowledge is also up, so the core side of both FIFOs can leave
# its flush until the next acknowledge after rst_n. The miter holds both
# cores with their RX and TX FIFOs and the serial reset synchronizers of the
# port, on a free core clock and a free serial clock (multiclock). Every
# output, register and storage word must match, except the flag and the
# core side of the FIFOs while the flags differ and one core edge after.

[options]
mode prove
multiclock on
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_rtlil m11_first_step.il
read_slang -I. --libmap m11.map --top m11_config
prep -top m11_miter
# FIFO storage as registers
memory_map
opt -fast

[file m11.map]
library gold rdn_tdm_core_gold.v;
library work rdn_tdm_core.v, rdn_frame_fifo.v, rdn_sync.v, rdn_reset_sync.v, rdn_secded7_enc.v, rdn_secded7_dec.v, m11_miter.sv, m11_config.sv;

[file m11_first_step.il]
# read_slang has no $initstate, so this register of the global proof clock
# marks the first step instead
module \m11_first_step
  wire output 1 \first
  attribute \init 1'1
  wire \held
  cell $ff $step
    parameter \WIDTH 1
    connect \D 1'0
    connect \Q \held
  end
  connect \first \held
end

[file m11_config.sv]
config m11_config;
  design work.m11_miter;
  default liblist work;
  instance m11_miter.gold.u_core use gold.rdn_tdm_core;
endconfig

[files]
rdn_tdm_regs.vh rtl/include/rdn_tdm_regs.vh
rdn_tdm_core_gold.v gold/rtl/tdm/rdn_tdm_core.v
rdn_tdm_core.v rtl/tdm/rdn_tdm_core.v
rdn_frame_fifo.v rtl/common/rdn_frame_fifo.v
rdn_sync.v rtl/common/rdn_sync.v
rdn_reset_sync.v rtl/common/rdn_reset_sync.v
rdn_secded7_enc.v rtl/common/rdn_secded7_enc.v
rdn_secded7_dec.v rtl/common/rdn_secded7_dec.v
m11_miter.sv dv/mutants/m11_miter.sv

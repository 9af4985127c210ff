# =============================================================================
# m47.sby : equivalence proof of converter fault m47
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged loop under gold/. The fault resets the loop's output period to
# ones. The period is loaded by every check step, and after a reset the
# sequencer reaches a range step or a form choice only through a check step.
# One sequencer drives the loop, divider and form choice of both versions,
# and the miter asks their outputs and registers to match, the period from
# the first check step on.

[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc yices

[script]
read_verilog -I. rdn_asrc_loop_gold.v
rename rdn_asrc_loop rdn_asrc_loop_gold
read_verilog -I. rdn_asrc_loop.v rdn_asrc_track.v rdn_asrc_acq.v rdn_asrc_div.v rdn_asrc_add.v rdn_secded7_enc.v rdn_secded7_dec.v rdn_asrc_seq.v
copy rdn_asrc_track rdn_asrc_track_gold
chtype -set rdn_asrc_loop_gold rdn_asrc_track_gold/u_loop
hierarchy
proc
flatten rdn_asrc_track rdn_asrc_track_gold
expose rdn_asrc_track_gold/u_loop.gap_reg rdn_asrc_track_gold/u_loop.period_reg rdn_asrc_track_gold/u_loop.lost_reg rdn_asrc_track_gold/u_loop.target_base_reg rdn_asrc_track_gold/u_loop.target_reg rdn_asrc_track_gold/u_loop.pred_reg rdn_asrc_track_gold/u_loop.error_reg rdn_asrc_track_gold/u_loop.error_ki_reg rdn_asrc_track_gold/u_loop.error_kp_reg rdn_asrc_track_gold/u_loop.error_abs_reg rdn_asrc_track_gold/u_loop.step_outside_reg rdn_asrc_track_gold/u_loop.step_past_reg rdn_asrc_track_gold/u_loop.error_small_reg rdn_asrc_track_gold/u_loop.error_large_reg rdn_asrc_track_gold/u_loop.in_period_reg rdn_asrc_track_gold/u_loop.out_period_reg rdn_asrc_track_gold/u_acq.state_reg rdn_asrc_track_gold/u_acq.second_reg rdn_asrc_track_gold/u_acq.edge_reg rdn_asrc_track_gold/u_acq.term_reg rdn_asrc_track_gold/u_acq.div_start rdn_asrc_track_gold/u_div.remainder_reg rdn_asrc_track_gold/u_div.divisor_reg rdn_asrc_track_gold/u_div.count_reg rdn_asrc_track_gold/u_div.busy_reg rdn_asrc_track_gold/u_div.bits_reg rdn_asrc_track_gold/u_div.quotient
expose rdn_asrc_track/u_loop.gap_reg rdn_asrc_track/u_loop.period_reg rdn_asrc_track/u_loop.lost_reg rdn_asrc_track/u_loop.target_base_reg rdn_asrc_track/u_loop.target_reg rdn_asrc_track/u_loop.pred_reg rdn_asrc_track/u_loop.error_reg rdn_asrc_track/u_loop.error_ki_reg rdn_asrc_track/u_loop.error_kp_reg rdn_asrc_track/u_loop.error_abs_reg rdn_asrc_track/u_loop.step_outside_reg rdn_asrc_track/u_loop.step_past_reg rdn_asrc_track/u_loop.error_small_reg rdn_asrc_track/u_loop.error_large_reg rdn_asrc_track/u_loop.in_period_reg rdn_asrc_track/u_loop.out_period_reg rdn_asrc_track/u_acq.state_reg rdn_asrc_track/u_acq.second_reg rdn_asrc_track/u_acq.edge_reg rdn_asrc_track/u_acq.term_reg rdn_asrc_track/u_acq.div_start rdn_asrc_track/u_div.remainder_reg rdn_asrc_track/u_div.divisor_reg rdn_asrc_track/u_div.count_reg rdn_asrc_track/u_div.busy_reg rdn_asrc_track/u_div.bits_reg rdn_asrc_track/u_div.quotient
expose rdn_asrc_seq/pstate_reg rdn_asrc_seq/clear_resume_reg
read_verilog -formal -sv -I. m47_miter.sv
prep -flatten -top m47_miter

[files]
rdn_asrc_regs.vh rtl/include/rdn_asrc_regs.vh
rdn_asrc_loop_gold.v gold/rtl/asrc/rdn_asrc_loop.v
rdn_asrc_loop.v rtl/asrc/rdn_asrc_loop.v
rdn_asrc_track.v rtl/asrc/rdn_asrc_track.v
rdn_asrc_acq.v rtl/asrc/rdn_asrc_acq.v
rdn_asrc_div.v rtl/asrc/rdn_asrc_div.v
rdn_asrc_add.v rtl/asrc/rdn_asrc_add.v
rdn_asrc_seq.v rtl/asrc/rdn_asrc_seq.v
rdn_secded7_enc.v rtl/common/rdn_secded7_enc.v
rdn_secded7_dec.v rtl/common/rdn_secded7_dec.v
m47_miter.sv dv/mutants/m47_miter.sv

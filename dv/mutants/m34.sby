# =============================================================================
# m34.sby : equivalence proof of converter fault m34
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged sequencer under gold/. The fault resets the last emission of the
# job port to ones. The port is loaded in the same step that raises the job
# valid, and a lane reads it only when the scheduler starts it, which needs
# that valid. Both versions start with a reset cycle and take the same
# inputs, and each drives its own scheduler, whose lane idle flags are free.

[options]
mode prove
depth 2
timeout 1200

[engines]
smtbmc yices

[script]
read_verilog -I. rdn_asrc_seq_gold.v
rename rdn_asrc_seq rdn_asrc_seq_gold
read_verilog -I. rdn_asrc_seq.v rdn_asrc_sched.v
proc
expose rdn_asrc_seq_gold/pstate_reg rdn_asrc_seq_gold/channel_reg rdn_asrc_seq_gold/marked_reg rdn_asrc_seq_gold/in_cnt_reg rdn_asrc_seq_gold/out_cnt_reg rdn_asrc_seq_gold/phase_reg rdn_asrc_seq_gold/lock_cnt_reg rdn_asrc_seq_gold/pos_valid_reg rdn_asrc_seq_gold/in_seen_reg rdn_asrc_seq_gold/out_seen_reg rdn_asrc_seq_gold/last_emit_reg rdn_asrc_seq_gold/fill_reg rdn_asrc_seq_gold/half_job_reg rdn_asrc_seq_gold/clear_after_reg rdn_asrc_seq_gold/index_reg rdn_asrc_seq_gold/clear_index_reg rdn_asrc_seq_gold/clear_resume_reg rdn_asrc_seq_gold/err_pending_reg rdn_asrc_seq_gold/err_corr_reg rdn_asrc_seq_gold/err_synd_reg rdn_asrc_seq_gold/err_addr_reg
expose rdn_asrc_seq/pstate_reg rdn_asrc_seq/channel_reg rdn_asrc_seq/marked_reg rdn_asrc_seq/in_cnt_reg rdn_asrc_seq/out_cnt_reg rdn_asrc_seq/phase_reg rdn_asrc_seq/lock_cnt_reg rdn_asrc_seq/pos_valid_reg rdn_asrc_seq/in_seen_reg rdn_asrc_seq/out_seen_reg rdn_asrc_seq/last_emit_reg rdn_asrc_seq/fill_reg rdn_asrc_seq/half_job_reg rdn_asrc_seq/clear_after_reg rdn_asrc_seq/index_reg rdn_asrc_seq/clear_index_reg rdn_asrc_seq/clear_resume_reg rdn_asrc_seq/err_pending_reg rdn_asrc_seq/err_corr_reg rdn_asrc_seq/err_synd_reg rdn_asrc_seq/err_addr_reg
expose rdn_asrc_sched/prefer_reg
read_verilog -formal -sv m34_miter.sv
prep -flatten -top m34_miter

[files]
rdn_asrc_regs.vh rtl/include/rdn_asrc_regs.vh
rdn_asrc_seq_gold.v gold/rtl/asrc/rdn_asrc_seq.v
rdn_asrc_seq.v rtl/asrc/rdn_asrc_seq.v
rdn_asrc_sched.v rtl/asrc/rdn_asrc_sched.v
m34_miter.sv dv/mutants/m34_miter.sv

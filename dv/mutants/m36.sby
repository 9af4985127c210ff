# =============================================================================
# m36.sby : equivalence proof of converter fault m36
# =============================================================================
# Run by scripts/mutants.py in the copy that holds the fault, with the
# unchanged sequencer under gold/. The fault changes the reset value of the
# flag that sends a cleared channel on to its history step, which every path
# into the clearing writes first. Both versions start with a reset cycle and
# take the same inputs. The miter asks every output and every internal
# register to match, and the flag to match in the clearing state, which
# k-induction proves at a small depth.

[options]
mode prove
depth 4
timeout 1200

[engines]
smtbmc yices

[script]
read_verilog -I. rdn_asrc_seq_gold.v
rename rdn_asrc_seq rdn_asrc_seq_gold
read_verilog -I. rdn_asrc_seq.v
proc
expose rdn_asrc_seq_gold/pstate_reg rdn_asrc_seq_gold/channel_reg rdn_asrc_seq_gold/marked_reg rdn_asrc_seq_gold/in_cnt_reg rdn_asrc_seq_gold/out_cnt_reg rdn_asrc_seq_gold/phase_reg rdn_asrc_seq_gold/lock_cnt_reg rdn_asrc_seq_gold/pos_valid_reg rdn_asrc_seq_gold/in_seen_reg rdn_asrc_seq_gold/out_seen_reg rdn_asrc_seq_gold/last_emit_reg rdn_asrc_seq_gold/fill_reg rdn_asrc_seq_gold/half_job_reg rdn_asrc_seq_gold/clear_after_reg rdn_asrc_seq_gold/index_reg rdn_asrc_seq_gold/clear_index_reg rdn_asrc_seq_gold/clear_resume_reg rdn_asrc_seq_gold/err_pending_reg rdn_asrc_seq_gold/err_corr_reg rdn_asrc_seq_gold/err_synd_reg rdn_asrc_seq_gold/err_addr_reg
expose rdn_asrc_seq/pstate_reg rdn_asrc_seq/channel_reg rdn_asrc_seq/marked_reg rdn_asrc_seq/in_cnt_reg rdn_asrc_seq/out_cnt_reg rdn_asrc_seq/phase_reg rdn_asrc_seq/lock_cnt_reg rdn_asrc_seq/pos_valid_reg rdn_asrc_seq/in_seen_reg rdn_asrc_seq/out_seen_reg rdn_asrc_seq/last_emit_reg rdn_asrc_seq/fill_reg rdn_asrc_seq/half_job_reg rdn_asrc_seq/clear_after_reg rdn_asrc_seq/index_reg rdn_asrc_seq/clear_index_reg rdn_asrc_seq/clear_resume_reg rdn_asrc_seq/err_pending_reg rdn_asrc_seq/err_corr_reg rdn_asrc_seq/err_synd_reg rdn_asrc_seq/err_addr_reg
read_verilog -formal -sv m36_miter.sv
prep -flatten -top m36_miter

[files]
rdn_asrc_regs.vh rtl/include/rdn_asrc_regs.vh
rdn_asrc_seq_gold.v gold/rtl/asrc/rdn_asrc_seq.v
rdn_asrc_seq.v rtl/asrc/rdn_asrc_seq.v
m36_miter.sv dv/mutants/m36_miter.sv

# =============================================================================
# seq_count.sby : LASER_IDLE and the trigger wait saturate, unbounded
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS bk_pkg.sv bk_seq_lfsr.sv bk_seq_rate.sv bk_shot_seq.sv bk_count_fv.sv bk_reset_start_fv.sv bk_shot_seq_count_fv.sv --top bk_shot_seq_count_fv
prep -top bk_shot_seq_count_fv

[files]
rtl/pkg/bk_pkg.sv
rtl/seq/bk_seq_lfsr.sv
rtl/seq/bk_seq_rate.sv
rtl/seq/bk_shot_seq.sv
formal/common/bk_count_fv.sv
formal/common/bk_reset_start_fv.sv
formal/seq/bk_shot_seq_count_fv.sv

# =============================================================================
# host_count.sby : OVERRUNS, COL_DROPS, COL_DONE and REC_ERRS saturate
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS bk_pkg.sv bk_host_regs.sv bk_count_fv.sv bk_reset_start_fv.sv bk_host_regs_count_fv.sv --top bk_host_regs_count_fv
prep -top bk_host_regs_count_fv

[files]
rtl/pkg/bk_pkg.sv
rtl/host/bk_host_regs.sv
formal/common/bk_count_fv.sv
formal/common/bk_reset_start_fv.sv
formal/host/bk_host_regs_count_fv.sv

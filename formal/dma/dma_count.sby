# =============================================================================
# dma_count.sby : REC_DROPS, EXP_DROPS, REC_DESCS and EXP_DESCS saturate
# =============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_count_fv.sv bk_reset_start_fv.sv bk_dma_count_fv.sv --top bk_dma_count_fv
prep -top bk_dma_count_fv

[files]
rtl/pkg/bk_pkg.sv
rtl/host/bk_dma_pkg.sv
rtl/host/bk_dma_regs.sv
formal/common/bk_count_fv.sv
formal/common/bk_reset_start_fv.sv
formal/dma/bk_dma_count_fv.sv

# =============================================================================
# dma_wback.sby : status write-backs after their data, retired in order
# =============================================================================

[tasks]
data
order
reach

[options]
data: mode prove
data: depth 1
order: mode prove
order: depth 1
reach: mode cover
reach: depth 30

[engines]
smtbmc bitwuzla

[script]
data: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_ORDER bk_dma_pkg.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_pair_fv.sv bk_dma_wback_fv.sv --top bk_dma_wback_fv
order: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_DATA bk_dma_pkg.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_pair_fv.sv bk_dma_wback_fv.sv --top bk_dma_wback_fv
reach: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_DATA -DDMA_NO_ORDER -DDMA_NO_LEMMAS bk_dma_pkg.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_pair_fv.sv bk_dma_wback_fv.sv --top bk_dma_wback_fv
prep -top bk_dma_wback_fv

[files]
rtl/host/bk_dma_pkg.sv
rtl/host/bk_dma_ring.sv
rtl/host/bk_dma_axi.sv
formal/dma/bk_dma_fv_pkg.sv
formal/dma/bk_dma_reset_fv.sv
formal/dma/bk_dma_pair_fv.sv
formal/dma/bk_dma_wback_fv.sv

# =============================================================================
# dma_owner.sby : record ring writes only owned descriptors, four at most
# =============================================================================

[tasks]
read
write
reach

[options]
read: mode prove
read: depth 4
write: mode prove
write: depth 4
reach: mode cover
reach: depth 16

[engines]
smtbmc bitwuzla

[script]
read: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_WRITE bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
write: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_READ bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
reach: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_READ -DDMA_NO_WRITE -DDMA_NO_LEMMAS bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
prep -top bk_dma_owner_fv

[files]
rtl/pkg/bk_pkg.sv
rtl/host/bk_dma_pkg.sv
rtl/host/bk_dma_regs.sv
rtl/host/bk_dma_ring.sv
rtl/host/bk_dma_axi.sv
formal/dma/bk_dma_owner_fv.sv

# =============================================================================
# dma_owner.sby : each ring writes only descriptors it owns
# =============================================================================

[tasks]
rec_read read
rec_write write
exp_read read
exp_write write
reach

[options]
read: mode prove
read: depth 1
write: mode prove
write: depth 1
reach: mode cover
reach: depth 20

[engines]
smtbmc bitwuzla

[script]
rec_read: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_WRITE -G RING=0 bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
rec_write: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_READ -G RING=0 bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
exp_read: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_WRITE -G RING=1 bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
exp_write: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_READ -G RING=1 bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
reach: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_READ -DDMA_NO_WRITE -DDMA_NO_LEMMAS -G RING=0 bk_pkg.sv bk_dma_pkg.sv bk_dma_regs.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_owner_fv.sv --top bk_dma_owner_fv
prep -top bk_dma_owner_fv

[files]
rtl/pkg/bk_pkg.sv
rtl/host/bk_dma_pkg.sv
rtl/host/bk_dma_regs.sv
rtl/host/bk_dma_ring.sv
rtl/host/bk_dma_axi.sv
formal/dma/bk_dma_fv_pkg.sv
formal/dma/bk_dma_reset_fv.sv
formal/dma/bk_dma_owner_fv.sv

# =============================================================================
# dma_port.sby : AXI4 requests held until taken, two rings
# =============================================================================

[tasks]
aw
ar
w
reach

[options]
aw: mode prove
ar: mode prove
w: mode prove
w: depth 1
reach: mode cover
reach: depth 24

[engines]
aw: abc pdr
ar: abc pdr
w: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
aw: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_AR -DDMA_NO_W -DDMA_NO_LEMMAS bk_dma_pkg.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_pair_fv.sv bk_dma_port_fv.sv --top bk_dma_port_fv
ar: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_AW -DDMA_NO_W -DDMA_NO_LEMMAS bk_dma_pkg.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_pair_fv.sv bk_dma_port_fv.sv --top bk_dma_port_fv
w: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_AW -DDMA_NO_AR bk_dma_pkg.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_pair_fv.sv bk_dma_port_fv.sv --top bk_dma_port_fv
reach: read_slang -DFORMAL -DSYNTHESIS -DDMA_NO_AW -DDMA_NO_AR -DDMA_NO_W -DDMA_NO_LEMMAS bk_dma_pkg.sv bk_dma_ring.sv bk_dma_axi.sv bk_dma_fv_pkg.sv bk_dma_reset_fv.sv bk_dma_pair_fv.sv bk_dma_port_fv.sv --top bk_dma_port_fv
prep -top bk_dma_port_fv

[files]
rtl/host/bk_dma_pkg.sv
rtl/host/bk_dma_ring.sv
rtl/host/bk_dma_axi.sv
formal/dma/bk_dma_fv_pkg.sv
formal/dma/bk_dma_reset_fv.sv
formal/dma/bk_dma_pair_fv.sv
formal/dma/bk_dma_port_fv.sv

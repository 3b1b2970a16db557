// ============================================================================
// bk_dtof_host.f : host-attached variant, AXI4-Lite and AXI4 DMA
// ============================================================================

-f bk_dtof_core.f
host/bk_dma_pkg.sv
host/bk_axil_slave.sv
host/bk_dma_regs.sv
host/bk_dma_ring.sv
host/bk_dma_axi.sv
host/bk_export.sv
host/bk_dma.sv
top/bk_dma_join.sv
top/bk_dtof_host.sv

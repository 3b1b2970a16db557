// ============================================================================
// bk_dma_join.sv : register bus split and interrupt join with the DMA
// ============================================================================

module bk_dma_join
  import bk_dma_pkg::*;
(
    // register bus from the AXI4-Lite slave, address bits 11:8 as the page
    input  logic        i_reg_req,
    input  logic [ 3:0] i_reg_page,
    output logic [31:0] o_reg_rdata,
    output logic        o_reg_err,

    // core registers
    output logic        o_core_req,
    input  logic [31:0] i_core_rdata,
    input  logic        i_core_err,

    // DMA registers
    output logic        o_dma_req,
    input  logic [31:0] i_dma_rdata,
    input  logic        i_dma_err,

    // interrupts
    input  logic i_core_irq,
    input  logic i_dma_irq,
    output logic o_irq
);

  logic dma_sel;

  // DMA page at 0x300..0x3FF, the core below it
  assign dma_sel     = (i_reg_page == DMA_PAGE);
  assign o_core_req  = i_reg_req & ~dma_sel;
  assign o_dma_req   = i_reg_req & dma_sel;
  assign o_reg_rdata = dma_sel ? i_dma_rdata : i_core_rdata;
  assign o_reg_err   = dma_sel ? i_dma_err : i_core_err;

  assign o_irq       = i_core_irq | i_dma_irq;

endmodule

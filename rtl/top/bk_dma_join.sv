// ============================================================================
// bk_dma_join.sv : register bus split and interrupt join with the DMA
// ============================================================================

module bk_dma_join
  import bk_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // register bus from the AXI4-Lite slave, address bits 11:8 as the page
    input  logic        i_reg_req,
    input  logic        i_reg_write,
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
  logic dma_page_r;

  // DMA page at 0x300..0x3FF, the core below it
  assign dma_sel    = (i_reg_page == DMA_PAGE);
  assign o_core_req = i_reg_req & ~dma_sel;
  assign o_dma_req  = i_reg_req & dma_sel;

  // Read data and the error of both register files belong to the previous
  // cycle's address, so they are selected by its page. The page is taken in
  // every cycle and in reset too, like the error flops it selects between.
  always_ff @(posedge i_clk) begin
    dma_page_r <= dma_sel;
  end

  assign o_reg_rdata = dma_page_r ? i_dma_rdata : i_core_rdata;
  assign o_reg_err   = dma_page_r ? i_dma_err : i_core_err;

  assign o_irq       = i_core_irq | i_dma_irq;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_reg_req));

  a_bus_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_reg_req |-> !$isunknown({i_reg_write, i_reg_page}));
`endif
// verilog_format: on

endmodule

// ============================================================================
// bk_dma_cover.sv : DMA halt and drop cover points
// ============================================================================

module bk_dma_cover
  import bk_dma_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic     [NUM_RINGS-1:0] i_halt,
    input err_src_e [NUM_RINGS-1:0] i_err_src,
    input logic     [NUM_RINGS-1:0] i_drop,
    input logic                     i_exp_refused
);

  // halt of each ring for each error source
  c_record_halt_descriptor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_REC] && i_err_src[RING_REC] == ERR_DESC);

  c_record_halt_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_REC] && i_err_src[RING_REC] == ERR_DATA);

  c_record_halt_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_REC] && i_err_src[RING_REC] == ERR_WBACK);

  c_record_halt_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_REC] && i_err_src[RING_REC] == ERR_USED);

  c_export_halt_descriptor :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_EXP] && i_err_src[RING_EXP] == ERR_DESC);

  c_export_halt_data :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_EXP] && i_err_src[RING_EXP] == ERR_DATA);

  c_export_halt_writeback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_EXP] && i_err_src[RING_EXP] == ERR_WBACK);

  c_export_halt_used :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_halt[RING_EXP] && i_err_src[RING_EXP] == ERR_USED);

  // drops on a full ring and refused export jobs
  c_record_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop[RING_REC]);

  c_export_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drop[RING_EXP]);

  c_export_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_exp_refused);

endmodule

bind bk_dma_regs bk_dma_cover u_cover (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_halt       (i_err & ~halted_r),
    .i_err_src    (i_err_src),
    .i_drop       ({|i_drops[RING_EXP], |i_drops[RING_REC]}),
    .i_exp_refused(i_exp_refused)
);

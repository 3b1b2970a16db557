// ============================================================================
// bk_dma_regs_count_check.sv : DMA counter saturation assertions
// ============================================================================

module bk_dma_regs_count_check
  import bk_pkg::*;
  import bk_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // counted events
    input logic [NUM_RINGS-1:0][1:0] i_drops,
    input logic                      i_exp_refused,
    input logic [NUM_RINGS-1:0]      i_done,

    // counters
    input logic [NUM_RINGS-1:0][CNT32_W-1:0] i_drops_count,
    input logic [NUM_RINGS-1:0][CNT32_W-1:0] i_descs_count
);

  // an export refused at its first beat counts with the ring's own drops
  logic [2:0] exp_drops_step;

  assign exp_drops_step = 3'(i_drops[RING_EXP]) + 3'(i_exp_refused);

  bk_count_check #(
      .STEP_W(2)
  ) u_rec_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_drops[RING_REC]),
      .i_count(i_drops_count[RING_REC])
  );

  bk_count_check #(
      .STEP_W(3)
  ) u_exp_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (exp_drops_step),
      .i_count(i_drops_count[RING_EXP])
  );

  bk_count_check u_rec_descs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_done[RING_REC]),
      .i_count(i_descs_count[RING_REC])
  );

  bk_count_check u_exp_descs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_done[RING_EXP]),
      .i_count(i_descs_count[RING_EXP])
  );

endmodule

bind bk_dma_regs bk_dma_regs_count_check u_count_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_drops      (i_drops),
    .i_exp_refused(i_exp_refused),
    .i_done       (i_done),
    .i_drops_count(drops_r),
    .i_descs_count(descs_r)
);

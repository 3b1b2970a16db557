// ============================================================================
// bk_dma_count_fv.sv : DMA counter saturation proof harness
// ============================================================================

module bk_dma_count_fv
  import bk_pkg::*;
  import bk_dma_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // register bus
    input logic                  i_reg_req,
    input logic                  i_reg_write,
    input logic [REG_ADDR_W-1:0] i_reg_addr,
    input logic [          31:0] i_reg_wdata,
    input logic [           3:0] i_reg_strb,

    // ring state and events
    input logic     [NUM_RINGS-1:0][JOB_CNT_W-1:0] i_ahead,
    input logic     [NUM_RINGS-1:0][JOB_CNT_W-1:0] i_claimed,
    input logic     [NUM_RINGS-1:0]                i_busy,
    input logic     [NUM_RINGS-1:0]                i_head_adv,
    input logic     [NUM_RINGS-1:0]                i_done,
    input logic     [NUM_RINGS-1:0][          1:0] i_drops,
    input logic     [NUM_RINGS-1:0]                i_err,
    input err_src_e [NUM_RINGS-1:0]                i_err_src,
    input logic     [NUM_RINGS-1:0][          1:0] i_err_resp,
    input logic                                    i_exp_refused
);

  // ==========================================================================
  // Reset and ring contract
  // ==========================================================================

  logic started;

  bk_reset_start_fv u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  // ==========================================================================
  // Design
  // ==========================================================================

  logic [         31:0]                 reg_rdata;
  logic                                 reg_err;
  logic                                 irq;
  logic [NUM_RINGS-1:0]                 run;
  logic [NUM_RINGS-1:0]                 halted;
  logic [NUM_RINGS-1:0][RING_IDX_W-1:0] owned;
  logic [NUM_RINGS-1:0][AXI_ADDR_W-1:0] desc_addr;
  logic [   NUM_CH-1:0]                 exp_mask;

  logic                                 unused_outputs;
  assign unused_outputs = ^{reg_rdata, reg_err, irq, run, halted, owned, desc_addr, exp_mask};

  bk_dma_regs #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg_req    (i_reg_req),
      .i_reg_write  (i_reg_write),
      .i_reg_addr   (i_reg_addr),
      .i_reg_wdata  (i_reg_wdata),
      .i_reg_strb   (i_reg_strb),
      .o_reg_rdata  (reg_rdata),
      .o_reg_err    (reg_err),
      .o_irq        (irq),
      .o_run        (run),
      .o_halted     (halted),
      .o_owned      (owned),
      .i_ahead      (i_ahead),
      .i_claimed    (i_claimed),
      .o_desc_addr  (desc_addr),
      .o_exp_mask   (exp_mask),
      .i_busy       (i_busy),
      .i_head_adv   (i_head_adv),
      .i_done       (i_done),
      .i_drops      (i_drops),
      .i_err        (i_err),
      .i_err_src    (i_err_src),
      .i_err_resp   (i_err_resp),
      .i_exp_refused(i_exp_refused)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  // an export refused at its first beat counts with the ring's own drops
  logic [2:0] exp_drops_step;

  assign exp_drops_step = 3'(i_drops[RING_EXP]) + 3'(i_exp_refused);

  bk_count_fv #(
      .STEP_W(2)
  ) u_rec_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_drops[RING_REC]),
      .i_count(u_dut.drops_r[RING_REC])
  );

  bk_count_fv #(
      .STEP_W(3)
  ) u_exp_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (exp_drops_step),
      .i_count(u_dut.drops_r[RING_EXP])
  );

  bk_count_fv u_rec_descs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_done[RING_REC]),
      .i_count(u_dut.descs_r[RING_REC])
  );

  bk_count_fv u_exp_descs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_done[RING_EXP]),
      .i_count(u_dut.descs_r[RING_EXP])
  );

endmodule

// ============================================================================
// bk_host_regs_count_fv.sv : host counter saturation proof harness
// ============================================================================

module bk_host_regs_count_fv
  import bk_pkg::*;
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

    // sequencer, record buffer and canceller
    input logic                      i_col_boundary,
    input logic        [NUM_CTX-1:0] i_ctx_busy,
    input seq_state_e                i_seq_state,
    input logic        [        1:0] i_bank_clear,
    input logic        [CNT32_W-1:0] i_idle_cycles,
    input logic                      i_overrun,
    input logic                      i_stopped,
    input logic                      i_port_err,
    input logic                      i_col_ready,
    input logic                      i_col_drop,
    input logic                      i_col_done,
    input logic                      i_rec_err,
    input logic                      i_lost_valid,
    input logic        [        1:0] i_lost_count,
    input logic                      i_cal_pending,
    input logic                      i_calibrated,
    input logic                      i_cal_busy,
    input logic                      i_cal_done,
    input logic signed [    W_W-1:0] i_wdata,
    input logic                      i_wdata_valid,

    // per-channel counters
    input logic [CNT32_W-1:0] i_cnt_offered,
    input logic [CNT32_W-1:0] i_cnt_accepted,
    input logic [CNT32_W-1:0] i_cnt_trunc,
    input logic [CNT32_W-1:0] i_cnt_notkept,
    input logic [CNT32_W-1:0] i_cnt_order,
    input logic [CNT32_W-1:0] i_cnt_port
);

  // ==========================================================================
  // Reset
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

  logic      [       31:0]             reg_rdata;
  logic                                reg_err;
  logic                                irq;
  ctx_t      [NUM_CTX-1:0]             ctx;
  chan_cfg_t [NUM_CTX-1:0][NUM_CH-1:0] chan_ctx;
  logic      [  CTX_W-1:0]             ctx_cur;
  logic                                enable;
  logic                                stop;
  logic                                abort;
  logic                                dither_en;
  logic      [       15:0]             dither_seed;
  logic                                cal;
  logic      [  CAL_W-1:0]             cal_cols;
  logic                                wsel_write;
  logic      [   CH_W-1:0]             wsel_ch;
  logic      [        3:0]             wsel_tap;
  logic      [        5:0]             cnt_sel;
  logic                                cnt_clear;

  logic                                unused_outputs;
  assign unused_outputs = ^{
    reg_rdata, reg_err, irq, ctx, chan_ctx, ctx_cur, enable, stop, abort, dither_en, dither_seed,
    cal, cal_cols, wsel_write, wsel_ch, wsel_tap, cnt_sel, cnt_clear
  };

  bk_host_regs #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (i_reg_req),
      .i_reg_write   (i_reg_write),
      .i_reg_addr    (i_reg_addr),
      .i_reg_wdata   (i_reg_wdata),
      .i_reg_strb    (i_reg_strb),
      .o_reg_rdata   (reg_rdata),
      .o_reg_err     (reg_err),
      .o_irq         (irq),
      .o_ctx         (ctx),
      .o_chan_ctx    (chan_ctx),
      .o_ctx_cur     (ctx_cur),
      .i_col_boundary(i_col_boundary),
      .i_ctx_busy    (i_ctx_busy),
      .o_enable      (enable),
      .o_stop        (stop),
      .o_abort       (abort),
      .o_dither_en   (dither_en),
      .o_dither_seed (dither_seed),
      .i_seq_state   (i_seq_state),
      .i_bank_clear  (i_bank_clear),
      .i_idle_cycles (i_idle_cycles),
      .i_overrun     (i_overrun),
      .i_stopped     (i_stopped),
      .i_port_err    (i_port_err),
      .i_col_ready   (i_col_ready),
      .i_col_drop    (i_col_drop),
      .i_col_done    (i_col_done),
      .i_rec_err     (i_rec_err),
      .i_lost_valid  (i_lost_valid),
      .i_lost_count  (i_lost_count),
      .o_cal         (cal),
      .o_cal_cols    (cal_cols),
      .i_cal_pending (i_cal_pending),
      .i_calibrated  (i_calibrated),
      .i_cal_busy    (i_cal_busy),
      .i_cal_done    (i_cal_done),
      .o_wsel_write  (wsel_write),
      .o_wsel_ch     (wsel_ch),
      .o_wsel_tap    (wsel_tap),
      .i_wdata       (i_wdata),
      .i_wdata_valid (i_wdata_valid),
      .o_cnt_sel     (cnt_sel),
      .o_cnt_clear   (cnt_clear),
      .i_cnt_offered (i_cnt_offered),
      .i_cnt_accepted(i_cnt_accepted),
      .i_cnt_trunc   (i_cnt_trunc),
      .i_cnt_notkept (i_cnt_notkept),
      .i_cnt_order   (i_cnt_order),
      .i_cnt_port    (i_cnt_port)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  // A column dropped by the record buffer and the columns lost to an abort
  // can be counted in one cycle.
  logic [2:0] drops_step;

  assign drops_step = 3'(i_col_drop) + (i_lost_valid ? 3'(i_lost_count) : 3'd0);

  bk_count_fv u_overruns (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_overrun),
      .i_count(u_dut.overruns_r)
  );

  bk_count_fv #(
      .STEP_W(3)
  ) u_col_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (drops_step),
      .i_count(u_dut.col_drops_r)
  );

  bk_count_fv u_col_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_col_done),
      .i_count(u_dut.col_done_r)
  );

  bk_count_fv u_rec_errs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_rec_err),
      .i_count(u_dut.rec_errs_r)
  );

endmodule

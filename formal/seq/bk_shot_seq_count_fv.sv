// ============================================================================
// bk_shot_seq_count_fv.sv : LASER_IDLE saturation proof harness
// ============================================================================

module bk_shot_seq_count_fv
  import bk_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_enable,
    input logic                   i_stop,
    input logic                   i_abort,
    input logic                   i_dither_en,
    input logic     [       15:0] i_dither_seed,
    input seq_ctx_t [NUM_CTX-1:0] i_ctx,
    input logic     [  CTX_W-1:0] i_ctx_cur,
    input logic                   i_init_done,
    input logic     [        1:0] i_bank_clear
);

  localparam int STEP_W = CNT32_W + 1;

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

  logic       [NUM_CTX-1:0] ctx_busy;
  logic                     col_boundary;
  logic                     laser_trig;
  logic       [  COL_W-1:0] column;
  logic                     shot_start;
  shot_t                    shot;
  logic                     acq_bank;
  logic                     col_done;
  col_info_t                col_info;
  seq_state_e               state;
  logic       [CNT32_W-1:0] idle_cycles;
  logic                     overrun;
  logic                     stopped;
  logic                     lost_valid;
  logic       [        1:0] lost_count;

  logic                     unused_outputs;
  assign unused_outputs = ^{
    ctx_busy, col_boundary, laser_trig, column, shot_start, shot, acq_bank, col_done, col_info,
    state, overrun, stopped, lost_valid, lost_count
  };

  bk_shot_seq u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_stop        (i_stop),
      .i_abort       (i_abort),
      .i_dither_en   (i_dither_en),
      .i_dither_seed (i_dither_seed),
      .i_ctx         (i_ctx),
      .i_ctx_cur     (i_ctx_cur),
      .o_ctx_busy    (ctx_busy),
      .o_col_boundary(col_boundary),
      .i_init_done   (i_init_done),
      .i_bank_clear  (i_bank_clear),
      .o_laser_trig  (laser_trig),
      .o_column      (column),
      .o_shot_start  (shot_start),
      .o_shot        (shot),
      .o_acq_bank    (acq_bank),
      .o_col_done    (col_done),
      .o_col_info    (col_info),
      .o_state       (state),
      .o_idle_cycles (idle_cycles),
      .o_overrun     (overrun),
      .o_stopped     (stopped),
      .o_lost_valid  (lost_valid),
      .o_lost_count  (lost_count)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  // The wait of a trigger is counted aside and added whole with the trigger
  // that ends it, so both counts must saturate rather than wrap.
  logic              wait_clear;
  logic [STEP_W-1:0] idle_step;

  assign wait_clear = u_dut.fire || u_dut.start;
  assign idle_step  = u_dut.idle_add ? STEP_W'(u_dut.late_r) + STEP_W'(u_dut.late) : '0;

  bk_count_fv u_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(wait_clear),
      .i_step (u_dut.late),
      .i_count(u_dut.late_r)
  );

  bk_count_fv #(
      .STEP_W(STEP_W)
  ) u_laser_idle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (idle_step),
      .i_count(idle_cycles)
  );

endmodule

// ============================================================================
// bk_shot_seq_count_check.sv : LASER_IDLE saturation assertions
// ============================================================================

module bk_shot_seq_count_check
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // trigger wait
    input logic               i_fire,
    input logic               i_start,
    input logic               i_late,
    input logic               i_idle_add,
    input logic [CNT32_W-1:0] i_late_count,

    input logic [CNT32_W-1:0] i_idle_cycles
);

  localparam int STEP_W = CNT32_W + 1;

  // The wait of a trigger is counted aside and added whole with the trigger
  // that ends it, so both counts must saturate rather than wrap.
  logic              wait_clear;
  logic [STEP_W-1:0] idle_step;

  assign wait_clear = i_fire || i_start;
  assign idle_step  = i_idle_add ? STEP_W'(i_late_count) + STEP_W'(i_late) : '0;

  bk_count_check u_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(wait_clear),
      .i_step (i_late),
      .i_count(i_late_count)
  );

  bk_count_check #(
      .STEP_W(STEP_W)
  ) u_laser_idle (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (idle_step),
      .i_count(i_idle_cycles)
  );

endmodule

bind bk_shot_seq bk_shot_seq_count_check u_count_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_fire       (fire),
    .i_start      (start),
    .i_late       (late),
    .i_idle_add   (idle_add),
    .i_late_count (late_r),
    .i_idle_cycles(o_idle_cycles)
);

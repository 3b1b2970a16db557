// ============================================================================
// bk_host_regs_count_check.sv : host counter saturation assertions
// ============================================================================

module bk_host_regs_count_check
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // counted events
    input logic       i_overrun,
    input logic       i_col_drop,
    input logic       i_lost_valid,
    input logic [1:0] i_lost_count,
    input logic       i_col_done,
    input logic       i_rec_err,

    // counters
    input logic [CNT32_W-1:0] i_overruns,
    input logic [CNT32_W-1:0] i_col_drops,
    input logic [CNT32_W-1:0] i_col_done_count,
    input logic [CNT32_W-1:0] i_rec_errs
);

  // A column dropped by the record buffer and the columns lost to an abort
  // can be counted in one cycle.
  logic [2:0] drops_step;

  assign drops_step = 3'(i_col_drop) + (i_lost_valid ? 3'(i_lost_count) : 3'd0);

  bk_count_check u_overruns (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_overrun),
      .i_count(i_overruns)
  );

  bk_count_check #(
      .STEP_W(3)
  ) u_col_drops (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (drops_step),
      .i_count(i_col_drops)
  );

  bk_count_check u_col_done (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_col_done),
      .i_count(i_col_done_count)
  );

  bk_count_check u_rec_errs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_step (i_rec_err),
      .i_count(i_rec_errs)
  );

endmodule

bind bk_host_regs bk_host_regs_count_check u_count_check (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_overrun       (i_overrun),
    .i_col_drop      (i_col_drop),
    .i_lost_valid    (i_lost_valid),
    .i_lost_count    (i_lost_count),
    .i_col_done      (i_col_done),
    .i_rec_err       (i_rec_err),
    .i_overruns      (overruns_r),
    .i_col_drops     (col_drops_r),
    .i_col_done_count(col_done_r),
    .i_rec_errs      (rec_errs_r)
);

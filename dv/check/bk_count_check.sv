// ============================================================================
// bk_count_check.sv : saturating 32-bit counter assertions
// ============================================================================

module bk_count_check
  import bk_pkg::*;
#(
    parameter int STEP_W           = 1,
    parameter bit CLEAR_KEEPS_STEP = 1'b0
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_clear,
    input logic [ STEP_W-1:0] i_step,
    input logic [CNT32_W-1:0] i_count
);

  localparam int SUM_W = ((STEP_W > CNT32_W) ? STEP_W : CNT32_W) + 1;
  localparam logic [CNT32_W-1:0] COUNT_FULL = '1;

  // ==========================================================================
  // Start of checking
  // ==========================================================================

  // The counting rules wait for the first reset cycle, because a bind can
  // hold copies of the increments that only a reset aligns with the design.
  logic armed_r;

  initial armed_r = 1'b0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b1;
    end
  end

  // ==========================================================================
  // Expected count
  // ==========================================================================

  logic               counting;
  logic [  SUM_W-1:0] sum;
  logic [CNT32_W-1:0] expect_count;
  logic [ STEP_W-1:0] step_prev_r;
  logic [  SUM_W-1:0] clear_sum;
  logic [CNT32_W-1:0] clear_count;

  assign counting     = armed_r && i_rst_n && !i_clear;
  assign sum          = SUM_W'(i_count) + SUM_W'(i_step);
  assign expect_count = (sum > SUM_W'(COUNT_FULL)) ? COUNT_FULL : sum[CNT32_W-1:0];

  always_ff @(posedge i_clk) begin
    step_prev_r <= i_rst_n ? i_step : '0;
  end

  // A clear pulse one cycle after its write restarts the counter from the
  // steps of the write cycle and of its own.
  assign clear_sum    = SUM_W'(step_prev_r) + SUM_W'(i_step);
  assign clear_count  = !CLEAR_KEEPS_STEP ? '0 :
                        (clear_sum > SUM_W'(COUNT_FULL)) ? COUNT_FULL : clear_sum[CNT32_W-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
  a_reset_zero :
  assert property (@(posedge i_clk) !i_rst_n |=> i_count == '0);

  a_cleared :
  assert property (@(posedge i_clk) armed_r && i_rst_n && i_clear |=> i_count == $past(clear_count));

  a_never_down :
  assert property (@(posedge i_clk) counting |=> i_count >= $past(i_count));

  a_full_stays :
  assert property (@(posedge i_clk) counting && i_count == COUNT_FULL |=> i_count == COUNT_FULL);

  a_step_added :
  assert property (@(posedge i_clk)
    counting && i_count != COUNT_FULL |=> i_count == $past(expect_count));
// verilog_format: on

endmodule

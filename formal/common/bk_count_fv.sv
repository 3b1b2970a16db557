// ============================================================================
// bk_count_fv.sv : saturating 32-bit counter check
// ============================================================================

module bk_count_fv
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
  // Previous cycle
  // ==========================================================================

  // The first cycle has no previous one, which only the formal tools see.

  /* verilator lint_off PROCASSINIT */

  logic               seen_r = 1'b0;

  /* verilator lint_on PROCASSINIT */
  logic               rst_n_r;
  logic               clear_r;
  logic [ STEP_W-1:0] step_r;
  logic [CNT32_W-1:0] count_r;
  logic [ STEP_W-1:0] held_r;
  logic [ STEP_W-1:0] held_prev_r;
  logic [  SUM_W-1:0] sum;
  logic [CNT32_W-1:0] expect_count;
  logic [  SUM_W-1:0] clear_sum;
  logic [CNT32_W-1:0] clear_count;

  // held_r is the step of the cycle before, as the counter keeps it for a
  // clear, and a harness ties it to the design
  always_ff @(posedge i_clk) begin
    seen_r      <= 1'b1;
    rst_n_r     <= i_rst_n;
    clear_r     <= i_clear;
    step_r      <= i_step;
    count_r     <= i_count;
    held_r      <= i_rst_n ? i_step : '0;
    held_prev_r <= held_r;
  end

  assign sum = SUM_W'(count_r) + SUM_W'(step_r);
  assign expect_count = (sum > SUM_W'(COUNT_FULL)) ? COUNT_FULL : sum[CNT32_W-1:0];

  // A clear pulse one cycle after its write restarts the counter from the
  // steps of the write cycle and of its own.
  assign clear_sum = SUM_W'(held_prev_r) + SUM_W'(step_r);
  assign clear_count = !CLEAR_KEEPS_STEP ? '0 :
                       (clear_sum > SUM_W'(COUNT_FULL)) ? COUNT_FULL : clear_sum[CNT32_W-1:0];

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_comb begin
    if (seen_r) begin
      if (!rst_n_r) begin
        a_reset_zero : assert (i_count == '0);
      end else if (clear_r) begin
        a_cleared : assert (i_count == clear_count);
      end else begin
        a_never_down : assert (i_count >= count_r);
        a_full_stays : assert ((count_r != COUNT_FULL) || (i_count == COUNT_FULL));
        a_step_added : assert ((count_r == COUNT_FULL) || (i_count == expect_count));
      end
    end
  end

endmodule

// ============================================================================
// bk_admit_lane_count_check.sv : channel counter saturation assertions
// ============================================================================

module bk_admit_lane_count_check
  import bk_pkg::*;
  import bk_admit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cnt_clear,

    // counted events
    input logic              i_offer_valid,
    input logic              i_grant,
    input logic              i_inc_trunc,
    input logic [QCNT_W-1:0] i_inc_notkept,

    // counters
    input logic [CNT32_W-1:0] i_cnt_offered,
    input logic [CNT32_W-1:0] i_cnt_accepted,
    input logic [CNT32_W-1:0] i_cnt_trunc,
    input logic [CNT32_W-1:0] i_cnt_notkept
);

  // The lane registers each increment once before it adds it, so an offer
  // or a grant counts one cycle later. A clear pulse keeps the increment that
  // waits in its own cycle and the one before it.
  logic offer_seen_r;
  logic grant_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_seen_r <= 1'b0;
      grant_seen_r <= 1'b0;
    end else begin
      offer_seen_r <= i_offer_valid;
      grant_seen_r <= i_grant;
    end
  end

  bk_count_check #(
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_offered (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (offer_seen_r),
      .i_count(i_cnt_offered)
  );

  bk_count_check #(
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_accepted (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (grant_seen_r),
      .i_count(i_cnt_accepted)
  );

  bk_count_check #(
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_trunc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (i_inc_trunc),
      .i_count(i_cnt_trunc)
  );

  bk_count_check #(
      .STEP_W          (QCNT_W),
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_notkept (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (i_inc_notkept),
      .i_count(i_cnt_notkept)
  );

endmodule

bind bk_admit_lane bk_admit_lane_count_check u_count_check (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cnt_clear   (i_cnt_clear),
    .i_offer_valid (i_offer_valid),
    .i_grant       (i_grant),
    .i_inc_trunc   (inc_trunc_r),
    .i_inc_notkept (inc_notkept_r),
    .i_cnt_offered (o_cnt_offered),
    .i_cnt_accepted(o_cnt_accepted),
    .i_cnt_trunc   (o_cnt_trunc),
    .i_cnt_notkept (o_cnt_notkept)
);

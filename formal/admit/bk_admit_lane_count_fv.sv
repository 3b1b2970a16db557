// ============================================================================
// bk_admit_lane_count_fv.sv : channel counter saturation proof harness
// ============================================================================

module bk_admit_lane_count_fv
  import bk_pkg::*;
  import bk_admit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // shot slots, arrivals and service
    input logic                  i_cur_live,
    input logic                  i_cur_parity,
    input logic   [1:0][G_W-1:0] i_slot_g,
    input logic   [1:0]          i_slot_bank,
    input logic   [1:0]          i_pool_avail,
    input logic   [1:0]          i_final_ok,
    input logic   [1:0]          i_retire,
    input logic   [1:0]          i_start,
    input logic                  i_offer_valid,
    input offer_t                i_offer,
    input logic                  i_entry_valid,
    input entry_t                i_entry,
    input logic                  i_grant,
    input logic                  i_tr_grant,

    input logic i_cnt_clear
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

  logic                   g_req;
  logic                   pool_req;
  qent_t                  head;
  logic                   tr_req;
  tr_item_t               tr_item;
  logic     [        1:0] pending;
  logic     [CNT32_W-1:0] cnt_offered;
  logic     [CNT32_W-1:0] cnt_accepted;
  logic     [CNT32_W-1:0] cnt_trunc;
  logic     [CNT32_W-1:0] cnt_notkept;
  logic                   prev_offered;
  logic                   prev_accepted;
  logic                   prev_trunc;
  logic     [ QCNT_W-1:0] prev_notkept;

  logic                   unused_outputs;
  assign unused_outputs = ^{
    g_req, pool_req, head, tr_req, tr_item, pending, prev_offered, prev_accepted, prev_trunc,
    prev_notkept
  };

  bk_admit_lane u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cur_live     (i_cur_live),
      .i_cur_parity   (i_cur_parity),
      .i_slot_g       (i_slot_g),
      .i_slot_bank    (i_slot_bank),
      .i_pool_avail   (i_pool_avail),
      .i_final_ok     (i_final_ok),
      .i_retire       (i_retire),
      .i_start        (i_start),
      .i_offer_valid  (i_offer_valid),
      .i_offer        (i_offer),
      .i_entry_valid  (i_entry_valid),
      .i_entry        (i_entry),
      .o_g_req        (g_req),
      .o_pool_req     (pool_req),
      .o_head         (head),
      .i_grant        (i_grant),
      .o_tr_req       (tr_req),
      .o_tr_item      (tr_item),
      .i_tr_grant     (i_tr_grant),
      .o_pending      (pending),
      .i_cnt_clear    (i_cnt_clear),
      .o_cnt_offered  (cnt_offered),
      .o_cnt_accepted (cnt_accepted),
      .o_cnt_trunc    (cnt_trunc),
      .o_cnt_notkept  (cnt_notkept),
      .o_prev_offered (prev_offered),
      .o_prev_accepted(prev_accepted),
      .o_prev_trunc   (prev_trunc),
      .o_prev_notkept (prev_notkept)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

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

  // lemma for the induction
  always_comb begin
    if (started) begin
      a_steps_tied :
      assert ((offer_seen_r == u_dut.inc_offered_r) && (grant_seen_r == u_dut.inc_accepted_r));
    end
  end

  bk_count_fv #(
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_offered (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (offer_seen_r),
      .i_count(cnt_offered)
  );

  bk_count_fv #(
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_accepted (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (grant_seen_r),
      .i_count(cnt_accepted)
  );

  bk_count_fv #(
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_trunc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (u_dut.inc_trunc_r),
      .i_count(cnt_trunc)
  );

  bk_count_fv #(
      .STEP_W          (QCNT_W),
      .CLEAR_KEEPS_STEP(1'b1)
  ) u_notkept (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_cnt_clear),
      .i_step (u_dut.inc_notkept_r),
      .i_count(cnt_notkept)
  );

  // lemma for the induction
  always_comb begin
    if (started) begin
      a_prev_tied :
      assert ((prev_offered == u_offered.held_r) && (prev_accepted == u_accepted.held_r) &&
              (prev_trunc == u_trunc.held_r) && (prev_notkept == u_notkept.held_r));
    end
  end

endmodule

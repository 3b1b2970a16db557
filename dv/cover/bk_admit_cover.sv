// ============================================================================
// bk_admit_cover.sv : admission cover points
// ============================================================================

module bk_admit_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_queue_full,
    input logic i_guarantee_spent,
    input logic i_pool_spent,
    input logic i_cap_reached
);

  // offer refused by a full queue
  c_queue_full :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_queue_full);

  // offer beyond the shot's guarantee
  c_guarantee_spent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_guarantee_spent);

  // head dropped on an empty pool
  c_pool_spent :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_pool_spent);

  // head dropped at the cap with pool left
  c_cap_reached :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cap_reached);

endmodule

bind bk_admit_lane bk_admit_cover u_cover (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_queue_full     (arrive_space),
    .i_guarantee_spent(i_offer_valid && arrive_open && !arrive_ended && !arrive_g),
    .i_pool_spent     (head_valid && !head.guaranteed && !i_pool_avail[head.slot]),
    .i_cap_reached    (head_valid && !head.guaranteed && i_pool_avail[head.slot] && head_capped)
);

// ============================================================================
// bk_hist_cover.sv : histogram memory cover points
// ============================================================================

module bk_hist_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_forward_one,
    input logic i_forward_two,
    input logic i_forward_both,
    input logic i_bank_swap_same_word,
    input logic i_saturated
);

  // read-modify-write forwarding by distance
  c_forward_one :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_one);

  c_forward_two :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_two);

  c_forward_both :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_forward_both);

  // same word in the other bank, so nothing is forwarded
  c_bank_swap_same_word :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_bank_swap_same_word);

  // increment of a count at its maximum
  c_count_saturated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_saturated);

endmodule

bind bk_hist_rmw bk_hist_cover u_cover (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_forward_one(s1_valid_r && s1_hit_new && !s1_hit_old),
    .i_forward_two(s1_valid_r && s1_hit_old && !s1_hit_new),
    .i_forward_both(s1_valid_r && s1_hit_new && s1_hit_old),
    .i_bank_swap_same_word(s1_valid_r
        && ((s2_valid_r && s2_addr_r == s1_addr_r && s2_bank_r != s1_bank_r)
        || (s3_valid_r && s3_addr_r == s1_addr_r && s3_bank_r != s1_bank_r))),
    .i_saturated(s2_valid_r && s2_count == BIN_MAX)
);

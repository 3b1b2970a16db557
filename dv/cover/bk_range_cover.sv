// ============================================================================
// bk_range_cover.sv : range estimator cover points
// ============================================================================

module bk_range_cover
  import bk_range_pkg::*;
(
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_rank,
    input echo_t [ CANDS-1:0] i_cand,
    input logic  [ECHOES-1:0] i_repeat
);

  // one coarse bin is 256 key steps
  localparam int PAIR_GAP = 384;

  logic close_pair;

  // two reported zoom peaks of one column within one and a half coarse bins
  always_comb begin
    close_pair = 1'b0;
    for (int a = 0; a < ECHOES; a++) begin
      for (int b = a + 1; b < ECHOES; b++) begin
        if (i_cand[a].valid && i_cand[b].valid && !i_repeat[a] && !i_repeat[b]
            && (int'(i_cand[a].key) - int'(i_cand[b].key) <= PAIR_GAP)
            && (int'(i_cand[b].key) - int'(i_cand[a].key) <= PAIR_GAP)) begin
          close_pair = 1'b1;
        end
      end
    end
  end

  c_zoom_pair_one_bin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_rank && close_pair);

endmodule

bind bk_range_emit bk_range_cover u_cover (
    .i_clk   (i_clk),
    .i_rst_n (i_rst_n),
    .i_rank  (state_r == ST_RANK),
    .i_cand  (cand_r),
    .i_repeat(repeat_r)
);

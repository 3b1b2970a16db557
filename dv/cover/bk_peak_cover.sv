// ============================================================================
// bk_peak_cover.sv : zoom planner cover points
// ============================================================================

module bk_peak_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_xt_region_echo
);

  // coarse echo inside the first R range bins, never zoomed
  c_xt_region_echo :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_xt_region_echo);

endmodule

bind bk_peak_plan bk_peak_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_xt_region_echo(i_start && (|(i_used & ~eligible)))
);

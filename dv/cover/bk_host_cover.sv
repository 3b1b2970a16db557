// ============================================================================
// bk_host_cover.sv : register file cover points
// ============================================================================

module bk_host_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_commit_on_boundary,
    input logic i_commit_written_on_boundary,
    input logic i_commit_while_idle,
    input logic i_commit_refused
);

  // shadow set copied in the column-boundary cycle
  c_commit_on_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_on_boundary);

  // commit written in the boundary cycle waits for the next one
  c_commit_written_on_boundary :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_written_on_boundary);

  c_commit_while_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_while_idle);

  // commit refused for a pass below the minimum length
  c_commit_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_refused);

endmodule

bind bk_host_regs bk_host_cover u_cover (
    .i_clk                       (i_clk),
    .i_rst_n                     (i_rst_n),
    .i_commit_on_boundary        (commit_go && i_col_boundary),
    .i_commit_written_on_boundary(commit_set && i_col_boundary),
    .i_commit_while_idle         (commit_go && i_seq_state == SEQ_IDLE),
    .i_commit_refused            (commit_refused)
);

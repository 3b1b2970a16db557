// ============================================================================
// bk_rec_buf_cover.sv : record buffer cover points
// ============================================================================

module bk_rec_buf_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_column_drop,
    input logic i_protocol_error
);

  // whole column dropped for want of a slot
  c_column_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_column_drop);

  c_protocol_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_protocol_error);

endmodule

bind bk_rec_buf bk_rec_buf_cover u_cover (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_column_drop   (start_drop),
    .i_protocol_error(o_rec_err)
);

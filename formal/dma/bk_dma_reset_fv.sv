// ============================================================================
// bk_dma_reset_fv.sv : one reset cycle at the start of a proof
// ============================================================================

module bk_dma_reset_fv (
    input  logic i_clk,
    output logic o_rst_n
);

  // The proof starts from this initial value, which only the formal tools see.

  /* verilator lint_off PROCASSINIT */

  logic init_r = 1'b1;

  /* verilator lint_on PROCASSINIT */

  assign o_rst_n = !init_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

endmodule

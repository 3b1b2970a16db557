// ============================================================================
// bk_reset_start_fv.sv : proof starts in reset
// ============================================================================

module bk_reset_start_fv (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_started
);

  // The first cycle has no previous one, which only the formal tools see.

  /* verilator lint_off PROCASSINIT */

  logic started_r = 1'b0;

  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  assign o_started = started_r;

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

endmodule

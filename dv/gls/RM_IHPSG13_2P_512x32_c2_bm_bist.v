// ============================================================================
// RM_IHPSG13_2P_512x32_c2_bm_bist.v : port model of the kit macro for gate-level runs
// ============================================================================

module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [ 8:0] A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input  [31:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [ 8:0] A_BIST_ADDR,
    input  [31:0] A_BIST_DIN,
    input  [31:0] A_BIST_BM,
    input         B_CLK,
    input         B_MEN,
    input         B_WEN,
    input         B_REN,
    input  [ 8:0] B_ADDR,
    input  [31:0] B_DIN,
    input         B_DLY,
    output [31:0] B_DOUT,
    input  [31:0] B_BM,
    input         B_BIST_CLK,
    input         B_BIST_EN,
    input         B_BIST_MEN,
    input         B_BIST_WEN,
    input         B_BIST_REN,
    input  [ 8:0] B_BIST_ADDR,
    input  [31:0] B_BIST_DIN,
    input  [31:0] B_BIST_BM
);

  // BIST and delay pins are tied off by the RAM wrappers and ignored here
  bk_gls_sram #(
      .DEPTH (512),
      .WIDTH (32),
      .ADDR_W(9)
  ) u_sram (
      .A_CLK (A_CLK),
      .A_MEN (A_MEN),
      .A_WEN (A_WEN),
      .A_REN (A_REN),
      .A_ADDR(A_ADDR),
      .A_DIN (A_DIN),
      .A_BM  (A_BM),
      .A_DOUT(A_DOUT),
      .B_CLK (B_CLK),
      .B_MEN (B_MEN),
      .B_WEN (B_WEN),
      .B_REN (B_REN),
      .B_ADDR(B_ADDR),
      .B_DIN (B_DIN),
      .B_BM  (B_BM),
      .B_DOUT(B_DOUT)
  );

endmodule

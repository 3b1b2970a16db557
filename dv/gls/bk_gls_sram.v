// ============================================================================
// bk_gls_sram.v : behavioural SRAM port pair for gate-level runs
// ============================================================================

module bk_gls_sram #(
    parameter DEPTH  = 1024,
    parameter WIDTH  = 32,
    parameter ADDR_W = 10
) (
    input                   A_CLK,
    input                   A_MEN,
    input                   A_WEN,
    input                   A_REN,
    input      [ADDR_W-1:0] A_ADDR,
    input      [ WIDTH-1:0] A_DIN,
    input      [ WIDTH-1:0] A_BM,
    output reg [ WIDTH-1:0] A_DOUT,

    input                   B_CLK,
    input                   B_MEN,
    input                   B_WEN,
    input                   B_REN,
    input      [ADDR_W-1:0] B_ADDR,
    input      [ WIDTH-1:0] B_DIN,
    input      [ WIDTH-1:0] B_BM,
    output reg [ WIDTH-1:0] B_DOUT
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Both ports sample on the same edge, so a read sees the word from before
  // a write of the other port in that cycle, as the RAM wrappers expect.
  always @(posedge A_CLK) begin
    if (A_MEN && A_REN) begin
      A_DOUT <= mem[A_ADDR];
    end
    if (B_MEN && B_REN) begin
      B_DOUT <= mem[B_ADDR];
    end
    if (A_MEN && A_WEN) begin
      mem[A_ADDR] <= (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end
    if (B_MEN && B_WEN) begin
      mem[B_ADDR] <= (mem[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end
  end

endmodule

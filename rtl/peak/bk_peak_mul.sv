// ============================================================================
// bk_peak_mul.sv : two-stage unsigned multiplier
// ============================================================================

module bk_peak_mul #(
    parameter int A_W   = 16,
    parameter int B_W   = 16,
    parameter int PARTS = 2
) (
    input  logic               i_clk,
    input  logic [    A_W-1:0] i_a,
    input  logic [    B_W-1:0] i_b,
    output logic [A_W+B_W-1:0] o_product
);

  localparam int CHUNK_W = (B_W + PARTS - 1) / PARTS;
  localparam int PART_W = A_W + CHUNK_W;
  localparam int WIDE_W = A_W + PARTS * CHUNK_W;

  // ==========================================================================
  // Stage 1 : partial products
  // ==========================================================================

  logic [PARTS*CHUNK_W-1:0]             b_wide;
  logic [        PARTS-1:0][PART_W-1:0] part_r;

  always_comb begin
    b_wide          = '0;
    b_wide[B_W-1:0] = i_b;
  end

  always_ff @(posedge i_clk) begin
    for (int part = 0; part < PARTS; part++) begin
      part_r[part] <= PART_W'(i_a) * PART_W'(b_wide[part*CHUNK_W+:CHUNK_W]);
    end
  end

  // ==========================================================================
  // Stage 2 : sum
  // ==========================================================================

  logic [ WIDE_W-1:0] sum;
  logic [A_W+B_W-1:0] product_r;

  always_comb begin
    sum = '0;
    for (int part = 0; part < PARTS; part++) begin
      sum = sum + (WIDE_W'(part_r[part]) << (part * CHUNK_W));
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= sum[A_W+B_W-1:0];
  end

  assign o_product = product_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [A_W+B_W-1:0] exact;

  assign exact = (A_W + B_W)'(i_a) * (A_W + B_W)'(i_b);

  // The unit has no reset, so every check starts two cycles after its first
  // sample and needs no warm-up state.
  a_product :
  assert property (@(posedge i_clk) 1'b1 |-> ##2 o_product == $past(exact, 2));
`endif

endmodule

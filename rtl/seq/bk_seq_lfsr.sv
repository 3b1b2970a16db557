// ============================================================================
// bk_seq_lfsr.sv : trigger dither LFSR
// ============================================================================

module bk_seq_lfsr
  import bk_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_load,
    input  logic [        15:0] i_seed,
    input  logic                i_step,
    output logic [DITHER_W-1:0] o_dither
);

  // ==========================================================================
  // Fibonacci LFSR, x^16 + x^14 + x^13 + x^11 + 1
  // ==========================================================================

  localparam int LFSR_W = 16;

  logic [LFSR_W-1:0] state_r;
  logic [LFSR_W-1:0] state_nxt;
  logic [LFSR_W-1:0] stepped;

  // three steps per shot, so successive dithers share no bits
  always_comb begin
    stepped = state_r;
    for (int i = 0; i < DITHER_W; i++) begin
      stepped = {stepped[LFSR_W-2:0], stepped[15] ^ stepped[13] ^ stepped[12] ^ stepped[10]};
    end
  end

  always_comb begin
    state_nxt = state_r;
    if (i_load) begin
      state_nxt = (i_seed == '0) ? LFSR_W'(1) : i_seed;
    end else if (i_step) begin
      state_nxt = stepped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LFSR_W'(1);
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_dither = stepped[DITHER_W-1:0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_never_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r != '0);
`endif

endmodule

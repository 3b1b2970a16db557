// ============================================================================
// bk_ram_2p_fv.sv : small two-port RAM model for the proofs
// ============================================================================

module bk_ram_2p #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 24,
    parameter int ADDR_W = $clog2(DEPTH),
    parameter int KEEP_W = 2
) (
    input logic i_clk,

    input  logic              i_a_en,
    input  logic              i_a_we,
    input  logic [ADDR_W-1:0] i_a_addr,
    input  logic [ WIDTH-1:0] i_a_wdata,
    output logic [ WIDTH-1:0] o_a_rdata,

    input  logic              i_b_en,
    input  logic              i_b_we,
    input  logic [ADDR_W-1:0] i_b_addr,
    input  logic [ WIDTH-1:0] i_b_wdata,
    output logic [ WIDTH-1:0] o_b_rdata
);

  // Only the top address bit and the low KEEP_W bits are stored, so the
  // model holds 2 ** (KEEP_W + 1) words. An access to any other word fails.
  localparam int WORDS = 2 ** (KEEP_W + 1);

  logic [WORDS-1:0][WIDTH-1:0] mem_r;
  logic [WIDTH-1:0]            a_rdata_r;
  logic [WIDTH-1:0]            b_rdata_r;
  logic [ KEEP_W:0]            a_word;
  logic [ KEEP_W:0]            b_word;

  assign a_word = {i_a_addr[ADDR_W-1], i_a_addr[KEEP_W-1:0]};
  assign b_word = {i_b_addr[ADDR_W-1], i_b_addr[KEEP_W-1:0]};

  // writes
  always_ff @(posedge i_clk) begin
    if (i_a_en && i_a_we) begin
      mem_r[a_word] <= i_a_wdata;
    end
    if (i_b_en && i_b_we) begin
      mem_r[b_word] <= i_b_wdata;
    end
  end

  // reads return the word before any write of this cycle
  always_ff @(posedge i_clk) begin
    if (i_a_en && !i_a_we) begin
      a_rdata_r <= mem_r[a_word];
    end
    if (i_b_en && !i_b_we) begin
      b_rdata_r <= mem_r[b_word];
    end
  end

  assign o_a_rdata = a_rdata_r;
  assign o_b_rdata = b_rdata_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // The owner is in reset in the first cycle, which only the formal tools
  // see, so the checks start in the second.

  /* verilator lint_off PROCASSINIT */

  logic checks_r = 1'b0;

  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge i_clk) begin
    checks_r <= 1'b1;
  end

  always_comb begin
    if (checks_r && i_a_en) begin
      assert (i_a_addr[ADDR_W-2:KEEP_W] == '0);
    end
    if (checks_r && i_b_en) begin
      assert (i_b_addr[ADDR_W-2:KEEP_W] == '0);
    end
  end

endmodule

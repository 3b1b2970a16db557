// ============================================================================
// bk_xtalk_wstore.sv : canceller weight store in flops
// ============================================================================

module bk_xtalk_wstore
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic              i_rd_en,
    input  logic   [CH_W-1:0] i_rd_ch,
    output wword_t            o_rd_word,

    input  logic   [CH_W-1:0] i_mod_ch,
    output wword_t            o_mod_word,

    input logic              i_wr_en,
    input logic   [CH_W-1:0] i_wr_ch,
    input wword_t            i_wr_word
);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Only the written bits are reset. A channel whose bit is clear reads as
  // zero, so a calibration start clears every weight in one cycle. The words
  // are a packed array with one enable per channel, so synthesis keeps them
  // as flops instead of inferring a memory.
  localparam int CH_IDX_W = $clog2(NUM_CH);

  wword_t [NUM_CH-1:0] word_r;
  logic   [NUM_CH-1:0] written_r;
  wword_t              rd_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_clear) begin
      written_r <= '0;
    end else if (i_wr_en && int'(i_wr_ch) < NUM_CH) begin
      written_r[i_wr_ch[CH_IDX_W-1:0]] <= 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_word
    always_ff @(posedge i_clk) begin
      if (i_wr_en && i_wr_ch == CH_W'(unsigned'(c))) begin
        word_r[c] <= i_wr_word;
      end
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================

  function automatic wword_t read_word(input logic [CH_W-1:0] ch);
    wword_t word;
    word = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (ch == CH_W'(unsigned'(c)) && written_r[c]) begin
        word = word_r[c];
      end
    end
    return word;
  endfunction

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_word_r <= read_word(i_rd_ch);
    end
  end

  assign o_rd_word  = rd_word_r;
  assign o_mod_word = read_word(i_mod_ch);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  no_clear_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && i_wr_en))
  else $error("weight clear during a write");

  write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> int'(i_wr_ch) < NUM_CH)
  else $error("weight write beyond the channel count");
`endif
  // verilog_format: on

endmodule

// ============================================================================
// bk_xtalk_wstore.sv : canceller weight store in flops
// ============================================================================

module bk_xtalk_wstore
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
#(
    parameter int NUM_CH = 32,
    parameter int LANES  = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic              i_rd_en,
    input  logic   [CH_W-1:0] i_rd_ch,
    output wword_t            o_rd_word,

    input logic                                   i_wr_en,
    input logic        [   CH_W-1:0]              i_wr_ch,
    input group_t                                 i_wr_group,
    input logic signed [LANES/2-1:0][DELTA_W-1:0] i_wr_delta
);

  localparam int HALF = LANES / 2;
  localparam int SUMW_W = DELTA_W + 1;
  localparam int CH_IDX_W = $clog2(NUM_CH);

  // ==========================================================================
  // Storage
  // ==========================================================================

  // Only the written bits are reset. A channel whose bit is clear reads as
  // zero, so a calibration start clears every weight in one cycle. The words
  // are a packed array with one enable per channel, so synthesis keeps them
  // as flops instead of inferring a memory.
  wword_t [NUM_CH-1:0] word_r;
  logic   [NUM_CH-1:0] written_r;
  wword_t              rd_word_r;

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

  // ==========================================================================
  // Update register
  // ==========================================================================

  // The update is registered on entry and applied in the next cycle, so every
  // input bit drives one flop and the sum runs from flop to flop.
  logic                                wr_valid_r;
  logic        [CH_W-1:0]              wr_ch_r;
  group_t                              wr_group_r;
  logic signed [HALF-1:0][DELTA_W-1:0] wr_delta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_ch_r    <= i_wr_ch;
    wr_group_r <= i_wr_group;
    wr_delta_r <= i_wr_delta;
  end

  // ==========================================================================
  // Read-modify-write
  // ==========================================================================

  // w[k] + delta, clamped, for the taps of one group
  wword_t old_word;
  wword_t new_word;

  assign old_word = read_word(wr_ch_r);

  always_comb begin
    new_word = old_word;
    for (int l = 0; l < HALF; l++) begin
      logic        [       3:0] tap;
      logic signed [SUMW_W-1:0] total;
      tap   = 4'(int'(wr_group_r) * HALF + l);
      total = SUMW_W'(old_word[tap]) + SUMW_W'($signed(wr_delta_r[l]));
      if (total[SUMW_W-1:W_W-1] == '0 || total[SUMW_W-1:W_W-1] == '1) begin
        new_word[tap] = weight_t'(total[W_W-1:0]);
      end else begin
        new_word[tap] = total[SUMW_W-1] ? weight_t'(16'h8000) : weight_t'(16'h7fff);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_clear) begin
      written_r <= '0;
    end else if (wr_valid_r && int'(wr_ch_r) < NUM_CH) begin
      written_r[wr_ch_r[CH_IDX_W-1:0]] <= 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_word
    always_ff @(posedge i_clk) begin
      if (wr_valid_r && wr_ch_r == CH_W'(unsigned'(c))) begin
        word_r[c] <= new_word;
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // A read of the channel being updated takes the new word, because the
  // batch may read a channel in the cycle its last update is applied.
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      if (wr_valid_r && i_rd_ch == wr_ch_r) begin
        rd_word_r <= new_word;
      end else begin
        rd_word_r <= read_word(i_rd_ch);
      end
    end
  end

  assign o_rd_word = rd_word_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  no_clear_while_writing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_clear && (i_wr_en || wr_valid_r)))
  else $error("weight clear during a write");

  write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> int'(i_wr_ch) < NUM_CH)
  else $error("weight write beyond the channel count");

  // the update in the input register is the only one not yet forwarded
  no_read_of_arriving_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_en |-> !(i_wr_en && i_rd_ch == i_wr_ch))
  else $error("weight read of a channel with an update arriving");

  // weights stay in Q1.14 and the clamp never wraps
  for (genvar l = 0; l < HALF; l++) begin : g_weight_checks
    weight_write_clamped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_valid_r |->
        ($signed(wr_delta_r[l]) >= 0 && $signed(new_word[int'(wr_group_r)*HALF+l])
                                        >= $signed(old_word[int'(wr_group_r)*HALF+l]))
        || ($signed(wr_delta_r[l]) < 0 && $signed(new_word[int'(wr_group_r)*HALF+l])
                                        <= $signed(old_word[int'(wr_group_r)*HALF+l])))
    else $error("weight update wrapped");
  end
`endif
  // verilog_format: on

endmodule

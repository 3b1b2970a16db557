// ============================================================================
// bk_peak_nms.sv : non-maximum suppression window, two bins per step
// ============================================================================

module bk_peak_nms
  import bk_pkg::*;
  import bk_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // new pair, [0] even bin and [1] odd bin
    input logic                   i_advance,
    input logic    [RADIUS_W-1:0] i_radius,
    input pk_bin_t [         1:0] i_bin,
    input logic    [  PAIR_W-1:0] i_pair,
    input logic                   i_tag,
    input logic                   i_zoom,
    input logic    [   WIN_W-1:0] i_win,
    input logic                   i_last,

    // pair leaving the window (age 8)
    output logic     o_cand_valid,
    output pk_cand_t o_cand,
    output logic     o_tag,
    output logic     o_last
);

  // ==========================================================================
  // Window
  // ==========================================================================

  // Bins are held newest first. Bin k of the window is the odd bin of pair
  // age k/2 for even k and the even bin for odd k. A bin is final once 15
  // newer bins have been compared with it, which is true from age 8.
  localparam int BINS = 2 * WIN_PAIRS;
  localparam int DIST = 15;
  localparam int OLD_O = BINS - 2;
  localparam int OLD_E = BINS - 1;

  mf_t                               f_r        [BINS];
  logic  [     BINS-1:0]             part_r;
  logic  [     BINS-1:0]             inner_r;
  live_t [     BINS-1:0]             live_r;
  base_t [     BINS-1:0]             base_r;
  logic  [     BINS-1:0]             sat_r;
  logic  [     BINS-1:0]             left_ok_r;
  logic  [     BINS-1:0]             right_ok_r;
  logic  [WIN_PAIRS-1:0][PAIR_W-1:0] pair_r;
  logic  [WIN_PAIRS-1:0]             tag_r;
  logic  [WIN_PAIRS-1:0]             zoom_r;
  logic  [WIN_PAIRS-1:0][ WIN_W-1:0] win_r;
  logic  [WIN_PAIRS-1:0]             last_r;

  // ==========================================================================
  // Compares of the new pair against the window
  // ==========================================================================

  // One compare per bin pair serves both sides: ge_even[k] is win[k] >= new
  // even bin, so it clears the new bin's left test and passes win[k]'s right
  // test. Jobs follow each other without a gap, so a window bin of the
  // previous job is kept out of both tests by its tag, and a bin of another
  // zoom window by its window index.
  logic  [WIN_PAIRS-1:0]             same;
  logic  [     DIST-1:0]             ge_even;
  logic  [     DIST-2:0]             ge_odd;
  logic                              ge_pair;
  logic  [     DIST-1:0]             near_even;
  logic  [     DIST-2:0]             near_odd;
  logic                              left_even;
  logic                              left_odd;
  logic                              right_even;
  logic  [     BINS-1:0]             right_upd;

  always_comb begin
    for (int a = 0; a < WIN_PAIRS; a++) begin
      same[a] = (tag_r[a] == i_tag) && (win_r[a] == i_win);
    end
    for (int k = 0; k < DIST; k++) begin
      ge_even[k]   = (f_r[k] >= i_bin[0].f);
      near_even[k] = ((k + 1) <= int'(i_radius)) && same[k/2];
    end
    for (int k = 0; k < DIST - 1; k++) begin
      ge_odd[k]   = (f_r[k] >= i_bin[1].f);
      near_odd[k] = ((k + 2) <= int'(i_radius)) && same[k/2];
    end
    ge_pair   = (i_bin[0].f >= i_bin[1].f);

    // strictly greater than every data bin before
    left_even = 1'b1;
    for (int k = 0; k < DIST; k++) begin
      if (near_even[k] && part_r[k] && ge_even[k]) begin
        left_even = 1'b0;
      end
    end
    left_odd = !(i_bin[0].part && ge_pair);
    for (int k = 0; k < DIST - 1; k++) begin
      if (near_odd[k] && part_r[k] && ge_odd[k]) begin
        left_odd = 1'b0;
      end
    end

    // not less than every data bin after
    right_even = !i_bin[1].part || ge_pair;
    for (int k = 0; k < BINS; k++) begin
      right_upd[k] = right_ok_r[k];
      if (k < DIST) begin
        if (near_even[k] && i_bin[0].part && !ge_even[k]) begin
          right_upd[k] = 1'b0;
        end
      end
      if (k < DIST - 1) begin
        if (near_odd[k] && i_bin[1].part && !ge_odd[k]) begin
          right_upd[k] = 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Shift
  // ==========================================================================

  // The odd bin of the pair that leaves is kept as the left neighbour of
  // the next oldest even bin.
  mf_t              gone_f_r;
  logic             gone_part_r;
  logic             gone_sat_r;
  logic             gone_tag_r;
  logic [WIN_W-1:0] gone_win_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_r      <= '0;
      last_r      <= '0;
      gone_part_r <= 1'b0;
    end else if (i_advance) begin
      part_r      <= {part_r[BINS-3:0], i_bin[0].part, i_bin[1].part};
      last_r      <= {last_r[WIN_PAIRS-2:0], i_last};
      gone_part_r <= part_r[OLD_O];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      gone_f_r      <= f_r[OLD_O];
      gone_sat_r    <= sat_r[OLD_O];
      gone_tag_r    <= tag_r[WIN_PAIRS-1];
      gone_win_r    <= win_r[WIN_PAIRS-1];
      inner_r       <= {inner_r[BINS-3:0], i_bin[0].inner, i_bin[1].inner};
      f_r[0]        <= i_bin[1].f;
      live_r[0]     <= i_bin[1].live;
      base_r[0]     <= i_bin[1].base;
      sat_r[0]      <= i_bin[1].sat;
      f_r[1]        <= i_bin[0].f;
      live_r[1]     <= i_bin[0].live;
      base_r[1]     <= i_bin[0].base;
      sat_r[1]      <= i_bin[0].sat;
      left_ok_r[0]  <= left_odd;
      left_ok_r[1]  <= left_even;
      right_ok_r[0] <= 1'b1;
      right_ok_r[1] <= right_even;
      for (int k = 0; k < BINS - 2; k++) begin
        f_r[k+2]        <= f_r[k];
        live_r[k+2]     <= live_r[k];
        base_r[k+2]     <= base_r[k];
        sat_r[k+2]      <= sat_r[k];
        left_ok_r[k+2]  <= left_ok_r[k];
        right_ok_r[k+2] <= right_upd[k];
      end
      pair_r[0] <= i_pair;
      for (int k = 0; k < WIN_PAIRS - 1; k++) begin
        pair_r[k+1] <= pair_r[k];
      end
      tag_r  <= {tag_r[WIN_PAIRS-2:0], i_tag};
      zoom_r <= {zoom_r[WIN_PAIRS-2:0], i_zoom};
      win_r  <= {win_r[WIN_PAIRS-2:0], i_win};
    end
  end

  // ==========================================================================
  // Decision at age 8
  // ==========================================================================

  // The threshold needs F * L > Mg >= 0, so a maximum with F <= 0 is not
  // passed on.
  logic peak_even;
  logic peak_odd;
  logic left_even_same;
  logic right_odd_same;
  logic left_even_ok;
  logic right_odd_ok;
  logic sat_even;
  logic sat_odd;

  assign peak_even = part_r[OLD_E] && inner_r[OLD_E] && left_ok_r[OLD_E] && right_ok_r[OLD_E]
      && !f_r[OLD_E][MF_W-1] && (f_r[OLD_E] != '0);
  assign peak_odd  = part_r[OLD_O] && inner_r[OLD_O] && left_ok_r[OLD_O] && right_ok_r[OLD_O]
      && !f_r[OLD_O][MF_W-1] && (f_r[OLD_O] != '0);

  // neighbours for the interpolation, data bins of the same job and window
  assign left_even_same = (gone_tag_r == tag_r[WIN_PAIRS-1]) && (gone_win_r == win_r[WIN_PAIRS-1]);
  assign right_odd_same = (tag_r[WIN_PAIRS-2] == tag_r[WIN_PAIRS-1])
      && (win_r[WIN_PAIRS-2] == win_r[WIN_PAIRS-1]);
  assign left_even_ok = gone_part_r && left_even_same;
  assign right_odd_ok = part_r[OLD_O-1] && right_odd_same;

  // A zoom peak also takes the saturated flags of its two neighbours, with
  // or without data. A saturated bin gives the box template equal outputs
  // on itself and its neighbours, and suppression may keep a neighbour.
  assign sat_even = sat_r[OLD_E]
      || (zoom_r[WIN_PAIRS-1] && (sat_r[OLD_O] || (left_even_same && gone_sat_r)));
  assign sat_odd = sat_r[OLD_O]
      || (zoom_r[WIN_PAIRS-1] && (sat_r[OLD_E] || (right_odd_same && sat_r[OLD_O-1])));

  always_comb begin
    o_cand     = '0;
    o_cand.bin = {pair_r[WIN_PAIRS-1], !peak_even};
    if (peak_even) begin
      o_cand.f       = f_r[OLD_E][FPOS_W-1:0];
      o_cand.f_left  = gone_f_r;
      o_cand.f_right = f_r[OLD_O];
      o_cand.near_ok = left_even_ok && part_r[OLD_O];
      o_cand.live    = live_r[OLD_E];
      o_cand.base    = base_r[OLD_E];
      o_cand.sat     = sat_even;
    end else begin
      o_cand.f       = f_r[OLD_O][FPOS_W-1:0];
      o_cand.f_left  = f_r[OLD_E];
      o_cand.f_right = f_r[OLD_O-1];
      o_cand.near_ok = part_r[OLD_E] && right_odd_ok;
      o_cand.live    = live_r[OLD_O];
      o_cand.base    = base_r[OLD_O];
      o_cand.sat     = sat_odd;
    end
  end

  assign o_cand_valid = peak_even || peak_odd;
  assign o_tag        = tag_r[WIN_PAIRS-1];
  assign o_last       = last_r[WIN_PAIRS-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // neighbours with data cannot both be maxima
  a_one_peak_per_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(peak_even && peak_odd));

  // bins 1 to 30 of a zoom window have both neighbours in the window
  a_zoom_neighbours :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cand_valid && zoom_r[WIN_PAIRS-1]) |-> (peak_even ? left_even_same : right_odd_same));

  a_peak_is_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cand_valid |-> (pair_r[WIN_PAIRS-1] <= PAIR_LAST));
`endif

endmodule

// ============================================================================
// bk_dsp_ref.sv : reference peak, window start and t0 sums
// ============================================================================

module bk_dsp_ref
  import bk_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input dsp_ctx_t [NUM_CTX-1:0] i_ctx,

    // reference reads as they return
    input logic                    i_valid,
    input logic   [REF_PAIR_W-1:0] i_pair,
    input count_t [           1:0] i_hist,
    input logic                    i_bank,
    input logic                    i_has_coarse,
    input logic                    i_has_zoom,
    input logic   [     CTX_W-1:0] i_coarse_ctx,
    input logic   [     CTX_W-1:0] i_zoom_ctx,

    // flags of the period, valid from the cycle after the last pair
    output logic o_no_ref_coarse,
    output logic o_no_ref_zoom,
    output logic o_busy,

    // window start per bank and zoom column sums
    output logic      [1:0][REF_ZS_W-1:0] o_ref_zs,
    output logic                          o_t0_valid,
    output t0_stats_t                     o_t0
);

  localparam int COARSE_PAIRS = REF_COARSE_BINS / 2;
  localparam int REF_PAIRS = REF_BINS / 2;
  localparam int PEAK_W = $clog2(REF_COARSE_BINS);
  localparam int SUM_W = $bits(o_t0.sum);
  localparam int MOMENT_W = $bits(o_t0.moment);
  localparam int WEIGHT_W = $clog2(2 * (REF_BINS - REF_ZOOM_BASE));
  localparam int ZS_RAW_W = PEAK_W + CBIN_SHIFT;

  // 1.5 coarse bins ahead of the peak bin
  localparam logic [ZS_RAW_W-1:0] ZS_LEAD = ZS_RAW_W'(24);
  localparam logic [ZS_RAW_W-1:0] ZS_MAX = ZS_RAW_W'(REF_ZS_MAX);

  // ==========================================================================
  // Pair decode
  // ==========================================================================

  logic coarse_pair;
  logic coarse_first;
  logic zoom_first;
  logic ref_last;

  assign coarse_pair  = (i_pair < REF_PAIR_W'(COARSE_PAIRS));
  assign coarse_first = (i_pair == '0);
  assign zoom_first   = (i_pair == REF_PAIR_W'(COARSE_PAIRS));
  assign ref_last     = (i_pair == REF_PAIR_W'(REF_PAIRS - 1));

  // ==========================================================================
  // Hits against ref_min
  // ==========================================================================

  // Any count at or above ref_min is the same test as comparing the largest
  // count, without keeping the maximum.
  count_t ref_min_coarse;
  count_t ref_min_zoom;
  logic [SUM_W-1:0] pair_sum;
  logic [SUM_W-1:0] sum_r;
  logic hit_coarse;
  logic hit_zoom;
  logic found_coarse_r;
  logic found_zoom_r;
  logic no_ref_coarse_r;
  logic no_ref_zoom_r;

  assign ref_min_coarse = i_ctx[i_coarse_ctx].ref_min;
  assign ref_min_zoom   = i_ctx[i_zoom_ctx].ref_min;
  assign hit_coarse     = (i_hist[0] >= ref_min_coarse) || (i_hist[1] >= ref_min_coarse);
  assign hit_zoom       = (i_hist[0] >= ref_min_zoom) || (i_hist[1] >= ref_min_zoom);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      found_coarse_r  <= 1'b0;
      found_zoom_r    <= 1'b0;
      no_ref_coarse_r <= 1'b1;
      no_ref_zoom_r   <= 1'b1;
    end else if (i_valid) begin
      if (coarse_pair) begin
        found_coarse_r <= hit_coarse || (found_coarse_r && !coarse_first);
      end else begin
        found_zoom_r <= hit_zoom || (found_zoom_r && !zoom_first);
      end
      if (ref_last) begin
        no_ref_coarse_r <= !found_coarse_r || !i_ctx[i_coarse_ctx].ref_enable;
        no_ref_zoom_r   <= !(found_zoom_r || hit_zoom) || !i_ctx[i_zoom_ctx].ref_enable
                           || (sum_r + pair_sum == '0);
      end
    end
  end

  assign o_no_ref_coarse = no_ref_coarse_r;
  assign o_no_ref_zoom   = no_ref_zoom_r;

  // ==========================================================================
  // First coarse bin with the largest count
  // ==========================================================================

  logic                odd_larger;
  count_t              pair_max;
  logic   [PEAK_W-1:0] pair_bin;
  count_t              peak_count_r;
  logic   [PEAK_W-1:0] peak_bin_r;

  assign odd_larger = (i_hist[1] > i_hist[0]);
  assign pair_max   = odd_larger ? i_hist[1] : i_hist[0];
  assign pair_bin   = {i_pair[PEAK_W-2:0], odd_larger};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peak_count_r <= '0;
      peak_bin_r   <= '0;
    end else if (i_valid && coarse_pair && (coarse_first || pair_max > peak_count_r)) begin
      peak_count_r <= pair_max;
      peak_bin_r   <= pair_bin;
    end
  end

  // ==========================================================================
  // Zoom window sums
  // ==========================================================================

  // zoom bins 2q and 2q + 1 weigh 4q + 1 and 4q + 3
  logic [WEIGHT_W-1:0] weight_even;
  logic [WEIGHT_W-1:0] weight_odd;
  logic [MOMENT_W-1:0] pair_moment;
  logic [MOMENT_W-1:0] moment_r;

  assign weight_even = {i_pair[WEIGHT_W-3:0], 2'b01};
  assign weight_odd = {i_pair[WEIGHT_W-3:0], 2'b11};
  assign pair_sum = SUM_W'(i_hist[0]) + SUM_W'(i_hist[1]);
  assign pair_moment = MOMENT_W'(i_hist[0]) * MOMENT_W'(weight_even)
                     + MOMENT_W'(i_hist[1]) * MOMENT_W'(weight_odd);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r    <= '0;
      moment_r <= '0;
    end else if (i_valid && !coarse_pair) begin
      sum_r    <= zoom_first ? pair_sum : sum_r + pair_sum;
      moment_r <= zoom_first ? pair_moment : moment_r + pair_moment;
    end
  end

  // ==========================================================================
  // Window start and t0 sums
  // ==========================================================================

  logic                                   done_r;
  logic                                   done_bank_r;
  logic                                   done_coarse_r;
  logic                                   done_zoom_r;
  logic      [ZS_RAW_W-1:0]               zs_raw;
  logic      [REF_ZS_W-1:0]               zs_new;
  logic      [         1:0][REF_ZS_W-1:0] zs_r;
  logic                                   t0_valid_r;
  t0_stats_t                              t0_r;

  assign zs_raw = {peak_bin_r, CBIN_SHIFT'(0)};

  always_comb begin
    if (zs_raw < ZS_LEAD) begin
      zs_new = '0;
    end else if (zs_raw - ZS_LEAD > ZS_MAX) begin
      zs_new = REF_ZS_W'(REF_ZS_MAX);
    end else begin
      zs_new = zs_raw - ZS_LEAD;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r        <= 1'b0;
      done_bank_r   <= 1'b0;
      done_coarse_r <= 1'b0;
      done_zoom_r   <= 1'b0;
      zs_r          <= '0;
      t0_valid_r    <= 1'b0;
      t0_r          <= '0;
    end else begin
      done_r <= i_valid && ref_last;
      if (i_valid && ref_last) begin
        done_bank_r   <= i_bank;
        done_coarse_r <= i_has_coarse;
        done_zoom_r   <= i_has_zoom;
      end

      // the zoom column was filled at the start held before this update
      t0_valid_r <= done_r && done_zoom_r;
      if (done_r && done_zoom_r) begin
        // fields in t0_stats_t order (sum, moment, start, no_ref)
        t0_r <= {sum_r, moment_r, zs_r[done_bank_r], no_ref_zoom_r};
      end
      if (done_r && done_coarse_r) begin
        zs_r[done_bank_r] <= zs_new;
      end
    end
  end

  assign o_ref_zs   = zs_r;
  assign o_t0_valid = t0_valid_r;
  assign o_t0       = t0_r;
  assign o_busy     = done_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (SUM_W < COUNT_W + $clog2(REF_BINS - REF_ZOOM_BASE)) begin : g_bad_sum
    $error("t0 sum too narrow");
  end

  a_zs_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    REF_ZS_W'(REF_ZS_MAX) >= zs_r[0] && REF_ZS_W'(REF_ZS_MAX) >= zs_r[1]);
  a_pair_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_pair < REF_PAIR_W'(REF_PAIRS));
  a_t0_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_t0_valid |=> !o_t0_valid);
`endif

endmodule

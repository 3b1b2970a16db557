// ============================================================================
// bk_pileup_live.sv : live-shot count and log operands
// ============================================================================

module bk_pileup_live
  import bk_pkg::*;
  import bk_pileup_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input pileup_ctx_t  [NUM_CTX-1:0]             i_ctx,
    input pileup_chan_t [NUM_CTX-1:0][NUM_CH-1:0] i_chan_ctx,
    input logic                                   i_enable,

    input logic     i_valid,
    input rd_beat_t i_beat,

    output logic            o_valid,
    output pair_tag_t       o_tag,
    output mant_t     [1:0] o_live,
    output mant_t     [1:0] o_rest,
    output logic      [1:0] o_zero,
    output bin_tag_t  [1:0] o_bin
);

  // ==========================================================================
  // Beat context
  // ==========================================================================

  localparam int CH_SEL_W = $clog2(NUM_CH);

  // zoom pair index, the window above the pair within the window
  localparam int WIN_PAIR_W = SLOT_W - 1;
  localparam logic [WIN_PAIR_W-1:0] WIN_PAIR_LAST = '1;

  pileup_ctx_t               ctx;
  pileup_chan_t              chan;
  logic                      is_ref;
  logic                      is_zoom;
  count_t       [       1:0] beat_trunc;
  logic                      take_entry;
  logic                      take_bins;
  logic                      take_end;
  logic                      window_end;
  logic         [       8:0] dead_span;
  logic         [DBIN_W-1:0] dead_bins;
  logic                      gate_region;
  logic         [       6:0] pre_len;
  logic         [       6:0] guard;
  logic         [       6:0] ambient_end;
  logic         [       6:0] ambient_start;

  assign ctx        = i_ctx[i_beat.job.ctx];
  assign chan       = i_chan_ctx[i_beat.job.ctx][i_beat.job.ch[CH_SEL_W-1:0]];
  assign is_ref     = (i_beat.job.kind == JOB_REF);
  assign is_zoom    = (i_beat.job.kind == JOB_ZOOM);
  assign beat_trunc = is_ref ? '0 : i_beat.trunc;
  assign take_entry = i_enable && i_valid && (i_beat.seg != SEG_BINS);
  assign take_bins  = i_enable && i_valid && (i_beat.seg == SEG_BINS);
  assign take_end   = take_bins && i_beat.last;
  assign window_end = take_bins && is_zoom && (i_beat.pair[WIN_PAIR_W-1:0] == WIN_PAIR_LAST);

  // The bin that holds the end of the dead time is counted as live, because
  // on average only half of it is dead. A zoom window is 32 bins, so a
  // longer zoom dead time covers the whole window like 32 bins do.
  always_comb begin
    dead_span = is_zoom ? 9'(ctx.dead_time >> ZBIN_SHIFT) : 9'(ctx.dead_time >> CBIN_SHIFT);
    dead_bins = (dead_span > 9'(DBIN_LIMIT)) ? DBIN_LIMIT : DBIN_W'(dead_span);
    if (dead_bins != '0) begin
      dead_bins = dead_bins - 1'b1;
    end
  end

  assign gate_region = (chan.gate_start != '0) && (chan.gate_end >= chan.gate_start);

  // pre-pulse gate
  always_comb begin
    pre_len = (ctx.pre_len_log2 > 3'd6) ? 7'd64 : 7'(1) << ctx.pre_len_log2;
    guard   = {1'b0, ctx.guard};
    if (guard > PRE_BINS_U7 - pre_len) begin
      guard = PRE_BINS_U7 - pre_len;
    end
    ambient_end   = PRE_BINS_U7 - guard;
    ambient_start = ambient_end - pre_len;
  end

  // ==========================================================================
  // Entry counts
  // ==========================================================================

  // Prefix sums of the entry slots per region, so that the count of shots
  // still dead d bins into a region is total - prefix[d]. Coarse jobs use
  // regions 0 (span) and 1 (gate), zoom jobs one region per window.
  entry_sum_t                  entry_prefix_r[REGIONS] [ENTRY_SLOTS];
  entry_sum_t                  entry_total_r [REGIONS];
  entry_sum_t                  entry_run_r;
  entry_sum_t                  entry_run;
  entry_sum_t                  entry_mid;
  entry_sum_t                  entry_end;
  logic       [  REGION_W-1:0] entry_region;
  logic       [WIN_PAIR_W-1:0] entry_pair;

  always_comb begin
    unique case (i_beat.seg)
      SEG_GATE_ENTRY: entry_region = REGION_W'(1);
      SEG_ZENTRY:     entry_region = i_beat.pair[WIN_PAIR_W+:REGION_W];
      default:        entry_region = '0;
    endcase
  end

  assign entry_pair = i_beat.pair[WIN_PAIR_W-1:0];
  assign entry_run  = (entry_pair == '0) ? '0 : entry_run_r;
  assign entry_mid  = entry_run + entry_sum_t'(i_beat.trunc[0]);
  assign entry_end  = entry_mid + entry_sum_t'(i_beat.trunc[1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      entry_run_r <= '0;
    end else if (take_entry) begin
      entry_run_r <= entry_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_entry) begin
      entry_prefix_r[entry_region][{entry_pair, 1'b0}] <= entry_run;
      entry_prefix_r[entry_region][{entry_pair, 1'b1}] <= entry_mid;
      entry_total_r[entry_region]                      <= entry_end;
    end
  end

  // ==========================================================================
  // Truncation and event prefix sums
  // ==========================================================================

  trunc_sum_t trunc_sum_r;
  trunc_sum_t trunc_mid;
  trunc_sum_t trunc_end;
  hits_t      pair_trunc;
  prefix_t    prefix_r;
  prefix_t    prefix_mid;
  prefix_t    prefix_end;
  hits_t      pair_hist;

  function automatic trunc_sum_t trunc_add(input trunc_sum_t sum, input hits_t count);
    logic [TRUNC_SUM_W:0] wide;
    wide = {1'b0, sum} + (TRUNC_SUM_W + 1)'(count);
    return wide[TRUNC_SUM_W] ? trunc_sum_t'(TRUNC_SUM_MAX) : wide[TRUNC_SUM_W-1:0];
  endfunction

  // The pair sums are formed first to keep one adder in each recurrence.
  assign pair_trunc = hits_t'(beat_trunc[0]) + hits_t'(beat_trunc[1]);
  assign pair_hist  = hits_t'(i_beat.hist[0]) + hits_t'(i_beat.hist[1]);
  assign trunc_mid  = trunc_add(trunc_sum_r, hits_t'(beat_trunc[0]));
  assign trunc_end  = trunc_add(trunc_sum_r, pair_trunc);
  assign prefix_mid = prefix_r + prefix_t'(i_beat.hist[0]);
  assign prefix_end = prefix_r + prefix_t'(pair_hist);

  // Entry beats lead coarse and zoom jobs and restart the running sums. A
  // reference job has no entry beats, so the last beat of every job clears
  // them too. The event sum restarts at every zoom window, because the dead
  // time of one window never reaches into the next, while the truncation sum
  // runs on through the windows in time order.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trunc_sum_r <= '0;
      prefix_r    <= '0;
    end else if (take_entry || take_end) begin
      trunc_sum_r <= '0;
      prefix_r    <= '0;
    end else if (take_bins) begin
      trunc_sum_r <= trunc_end;
      prefix_r    <= window_end ? '0 : prefix_end;
    end
  end

  // ==========================================================================
  // Dead-time window
  // ==========================================================================

  // Entry q of the views holds the event prefix sums before bins 2(p-q) and
  // 2(p-q)+1 for the incoming pair p, entry 0 being the pair itself.
  prefix_t                 even_history_r[1:HISTORY];
  prefix_t                 odd_history_r [1:HISTORY];
  prefix_t                 even_view     [HISTORY+1];
  prefix_t                 odd_view      [HISTORY+1];
  logic    [HISTORY_W-1:0] window_half;
  logic                    window_odd;
  prefix_t                 window_old    [        2];

  always_comb begin
    even_view[0] = prefix_r;
    odd_view[0]  = prefix_mid;
    for (int q = 1; q <= HISTORY; q++) begin
      even_view[q] = even_history_r[q];
      odd_view[q]  = odd_history_r[q];
    end
  end

  assign window_half = HISTORY_W'(dead_bins >> 1);
  assign window_odd  = dead_bins[0];

  always_comb begin
    if (window_odd) begin
      window_old[0] = odd_view[window_half+1];
      window_old[1] = even_view[window_half];
    end else begin
      window_old[0] = even_view[window_half];
      window_old[1] = odd_view[window_half];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 1; q <= HISTORY; q++) begin
        even_history_r[q] <= '0;
        odd_history_r[q]  <= '0;
      end
    end else if (take_entry || take_end || window_end) begin
      for (int q = 1; q <= HISTORY; q++) begin
        even_history_r[q] <= '0;
        odd_history_r[q]  <= '0;
      end
    end else if (take_bins) begin
      even_history_r[1] <= prefix_r;
      odd_history_r[1]  <= prefix_mid;
      for (int q = 2; q <= HISTORY; q++) begin
        even_history_r[q] <= even_history_r[q-1];
        odd_history_r[q]  <= odd_history_r[q-1];
      end
    end
  end

  // ==========================================================================
  // Stage 1 : per-bin operands
  // ==========================================================================

  logic                     count_valid_r;
  pair_tag_t                count_tag_r;
  logic       [SHOTS_W-1:0] count_shots_r;
  live_t                    count_floor_r;
  count_bin_t [        1:0] count_bin_r;
  count_bin_t [        1:0] count_bin;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [CBIN_W-1:0] bin;
      logic [  CBIN_W:0] gate_offset;

      bin                     = {i_beat.pair, 1'(b)};
      gate_offset             = {1'b0, bin} - PRE_BINS_U11 - {1'b0, chan.gate_start};

      count_bin[b].hist       = i_beat.hist[b];
      count_bin[b].trunc      = beat_trunc[b];
      count_bin[b].trunc_sum  = (b == 0) ? trunc_sum_r : trunc_mid;
      count_bin[b].prefix     = (b == 0) ? prefix_r : prefix_mid;
      count_bin[b].prefix_old = window_old[b];

      // reference bins have no entry counts, gate or ambient
      if (is_ref) begin
        count_bin[b].entry_use    = 1'b0;
        count_bin[b].entry_region = '0;
        count_bin[b].entry_slot   = '0;
      end else if (is_zoom) begin
        count_bin[b].entry_use    = 1'b1;
        count_bin[b].entry_region = i_beat.pair[WIN_PAIR_W+:REGION_W];
        count_bin[b].entry_slot   = {i_beat.pair[WIN_PAIR_W-1:0], 1'(b)};
      end else if (bin < SLOTS_U) begin
        count_bin[b].entry_use    = 1'b1;
        count_bin[b].entry_region = REGION_W'(0);
        count_bin[b].entry_slot   = bin[SLOT_W-1:0];
      end else begin
        count_bin[b].entry_use    = gate_region && (gate_offset < SLOTS_U11);
        count_bin[b].entry_region = REGION_W'(1);
        count_bin[b].entry_slot   = gate_offset[SLOT_W-1:0];
      end

      // zoom bins have no range gate and no ambient gate
      count_bin[b].out_gate = !is_ref && !is_zoom && (bin >= PRE_BINS_U)
                           && ((bin - PRE_BINS_U < chan.gate_start)
                            || (bin - PRE_BINS_U > chan.gate_end));
      count_bin[b].ambient = !is_ref && !is_zoom && (bin >= CBIN_W'(ambient_start))
                          && (bin < CBIN_W'(ambient_end));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_valid_r <= 1'b0;
    end else if (i_enable) begin
      count_valid_r <= take_bins;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      count_tag_r.job  <= i_beat.job;
      count_tag_r.pair <= i_beat.pair;
      count_tag_r.last <= i_beat.last;
      count_shots_r    <= is_zoom ? ctx.shots_zoom : ctx.shots_coarse;
      count_floor_r    <= ctx.live_floor;
      count_bin_r      <= count_bin;
    end
  end

  // ==========================================================================
  // Stage 2 : dead-time and entry sums
  // ==========================================================================

  logic                    sum_valid_r;
  pair_tag_t               sum_tag_r;
  logic      [SHOTS_W-1:0] sum_shots_r;
  live_t                   sum_floor_r;
  sum_bin_t  [        1:0] sum_bin_r;
  sum_bin_t  [        1:0] sum_bin;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      count_bin_t source;
      entry_sum_t entry_total;
      entry_sum_t entry_prefix;

      source               = count_bin_r[b];
      entry_total          = entry_total_r[source.entry_region];
      entry_prefix         = entry_prefix_r[source.entry_region][source.entry_slot];

      sum_bin[b].hist_full = (source.hist == count_t'(COUNT_MAX));
      sum_bin[b].hits      = hits_t'(source.hist) + hits_t'(source.trunc);
      sum_bin[b].trunc_sum = source.trunc_sum;
      sum_bin[b].dead_sum  = source.prefix - source.prefix_old;
      sum_bin[b].entry_sum = source.entry_use ? entry_total - entry_prefix : '0;
      sum_bin[b].out_gate  = source.out_gate;
      sum_bin[b].ambient   = source.ambient;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else if (i_enable) begin
      sum_valid_r <= count_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      sum_tag_r   <= count_tag_r;
      sum_shots_r <= count_shots_r;
      sum_floor_r <= count_floor_r;
      sum_bin_r   <= sum_bin;
    end
  end

  // ==========================================================================
  // Stage 3 : live-shot count
  // ==========================================================================

  logic            live_valid_r;
  pair_tag_t       live_tag_r;
  live_t           live_floor_r;
  live_bin_t [1:0] live_bin_r;
  live_bin_t [1:0] live_bin;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      live_bin[b].hist_full = sum_bin_r[b].hist_full;
      live_bin[b].hits = sum_bin_r[b].hits;
      live_bin[b].live      = live_sum_t'({1'b0, sum_shots_r})
                            - live_sum_t'({1'b0, sum_bin_r[b].trunc_sum})
                            - live_sum_t'({1'b0, sum_bin_r[b].dead_sum})
                            - live_sum_t'({1'b0, sum_bin_r[b].entry_sum});
      live_bin[b].out_gate = sum_bin_r[b].out_gate;
      live_bin[b].ambient = sum_bin_r[b].ambient;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_valid_r <= 1'b0;
    end else if (i_enable) begin
      live_valid_r <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      live_tag_r   <= sum_tag_r;
      live_floor_r <= sum_floor_r;
      live_bin_r   <= live_bin;
    end
  end

  // ==========================================================================
  // Stage 4 : flags and log operands
  // ==========================================================================

  logic            operand_valid_r;
  pair_tag_t       operand_tag_r;
  mant_t     [1:0] operand_live_r;
  mant_t     [1:0] operand_rest_r;
  logic      [1:0] operand_zero_r;
  bin_tag_t  [1:0] operand_bin_r;
  mant_t     [1:0] operand_live;
  mant_t     [1:0] operand_rest;
  logic      [1:0] operand_zero;
  bin_tag_t  [1:0] operand_bin;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      live_bin_t source;
      logic      positive;
      logic      nodata;
      logic      hits_cover;
      hits_t     live_hits;

      source = live_bin_r[b];
      positive = !source.live[LIVE_SUM_W-1] && (source.live != '0);
      live_hits = hits_t'(source.live);
      nodata = source.out_gate || !positive || (source.live < live_sum_t'({1'b0, live_floor_r}));
      hits_cover = source.hits >= live_hits;

      operand_live[b] = mant_t'(source.live);
      operand_rest[b] = hits_cover ? mant_t'(1) : mant_t'(live_hits - source.hits);
      operand_zero[b] = nodata || (source.hits == '0);
      operand_bin[b].live = source.live[LIVE_SUM_W-1] ? '0 : live_t'(source.live);
      operand_bin[b].nodata = nodata;
      operand_bin[b].sat = source.hist_full || (!nodata && hits_cover);
      operand_bin[b].ambient = source.ambient;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      operand_valid_r <= 1'b0;
    end else if (i_enable) begin
      operand_valid_r <= live_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      operand_tag_r  <= live_tag_r;
      operand_live_r <= operand_live;
      operand_rest_r <= operand_rest;
      operand_zero_r <= operand_zero;
      operand_bin_r  <= operand_bin;
    end
  end

  assign o_valid = operand_valid_r;
  assign o_tag   = operand_tag_r;
  assign o_live  = operand_live_r;
  assign o_rest  = operand_rest_r;
  assign o_zero  = operand_zero_r;
  assign o_bin   = operand_bin_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar b = 0; b < 2; b++) begin : g_check
    a_live_within_shots :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      live_valid_r |-> live_bin_r[b].live <= live_sum_t'(COUNT_MAX));

    a_data_bins_have_operands :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      operand_valid_r && !operand_zero_r[b]
        |-> operand_rest_r[b] != '0 && operand_rest_r[b] <= operand_live_r[b]);
  end

  a_entry_pair_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_entry |-> i_beat.pair < (is_zoom ? ZOOM_PAIRS_U : ENTRY_PAIRS_U));

  a_entry_segment_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_entry |-> !is_ref && (is_zoom == (i_beat.seg == SEG_ZENTRY)));

  a_ref_pair_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_bins && is_ref |-> i_beat.pair < REF_PAIRS_U);

  if (NUM_CH < NUM_CH_MAX) begin : g_narrow
    a_channel_in_build :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> is_ref || i_beat.job.ch < CH_W'(NUM_CH));
  end

  a_bins_pair_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take_bins |-> i_beat.pair < (is_zoom ? ZOOM_PAIRS_U : BIN_PAIRS_U));
`endif

endmodule

// ============================================================================
// bk_peak_intake.sv : input handshake, job table and window input stages
// ============================================================================

module bk_peak_intake
  import bk_pkg::*;
  import bk_peak_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input peak_ctx_t [NUM_CTX-1:0]             i_ctx,
    input logic      [NUM_CTX-1:0][NUM_CH-1:0] i_ctx_chan_en,

    input  logic     i_valid,
    output logic     o_ready,
    input  mf_beat_t i_beat,

    // plans of the echo unit, read by zoom jobs
    input zplan_t [1:0][NUM_CH-1:0] i_plan,

    // pair into the suppression window
    output logic                   o_advance,
    output logic    [RADIUS_W-1:0] o_radius,
    output pk_bin_t [         1:0] o_bin,
    output logic    [  PAIR_W-1:0] o_pair,
    output logic                   o_tag,
    output logic                   o_zoom,
    output logic    [   WIN_W-1:0] o_win,
    output logic                   o_last,

    // pair leaving the window
    input  logic i_window_cand,
    input  logic i_window_last,
    output logic o_cand_valid,
    output logic o_end,

    // threshold constants by tag
    output pk_limit_t [1:0] o_limit,

    // list hand-over to the echo unit
    input  logic    i_keep_busy,
    input  logic    i_echo_busy,
    input  logic    i_list_load,
    input  logic    i_list_tag,
    output pk_job_t o_list_job
);

  // The last pair of a job leaves the window eleven steps after it is taken.
  localparam logic [3:0] FLUSH_STEPS = 4'd11;
  localparam int CHAN_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  // ==========================================================================
  // Input handshake and job tracking
  // ==========================================================================

  logic       in_job_r;
  logic       tag_r;
  logic [1:0] in_use_r;
  logic [3:0] flush_r;
  logic       hold;
  logic       first_blocked;
  logic       accept;
  logic       first;
  logic       bubble;
  logic       advance;
  logic       job_coarse;
  logic       job_zoom;

  // A job needs a free table entry. The echo unit copies what it needs when
  // it takes the list, which frees the entry.
  assign first         = !in_job_r;
  assign first_blocked = first && in_use_r[tag_r];
  assign o_ready       = i_rst_n && !hold && !first_blocked;
  assign accept        = i_valid && o_ready;
  assign job_coarse    = (i_beat.job.kind == JOB_COARSE);
  assign job_zoom      = (i_beat.job.kind == JOB_ZOOM);

  // Between jobs the window is pushed on with empty steps so that the last
  // bins of a job are decided without waiting for the next job.
  assign bubble        = !accept && !hold && !in_job_r && (flush_r != '0);
  assign advance       = accept || bubble;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_job_r <= 1'b0;
      tag_r    <= 1'b0;
      in_use_r <= '0;
      flush_r  <= '0;
    end else begin
      if (accept) begin
        in_job_r <= !i_beat.last;
        if (i_beat.last) begin
          tag_r <= !tag_r;
        end
      end

      for (int t = 0; t < 2; t++) begin
        if (accept && first && (tag_r == t[0])) begin
          in_use_r[t] <= 1'b1;
        end else if (i_list_load && (i_list_tag == t[0])) begin
          in_use_r[t] <= 1'b0;
        end
      end

      if (accept && i_beat.last) begin
        flush_r <= FLUSH_STEPS;
      end else if (advance && (flush_r != '0)) begin
        flush_r <= flush_r - 4'd1;
      end
    end
  end

  // ==========================================================================
  // Context and plan of the beat
  // ==========================================================================

  // Clamp as the commit and the filter do, so that the radius and T stay in
  // range even for values that did not pass through them.
  logic   [RADIUS_W-1:0] beat_radius;
  logic   [  TMAG_W-1:0] beat_t_max;
  logic   [     K_W-1:0] beat_k;
  logic   [    XR_W-1:0] beat_r_lim;
  logic   [   WIN_W-1:0] beat_win;
  logic   [  DBIN_W-2:0] beat_half;
  zplan_t                beat_plan;
  logic                  beat_win_valid;
  logic                  beat_chan_en;
  logic                  beat_use;

  always_comb begin
    beat_radius = job_zoom ? i_ctx[i_beat.job.ctx].zradius : i_ctx[i_beat.job.ctx].radius;
    if (beat_radius == '0) begin
      beat_radius = RADIUS_MIN;
    end
    beat_t_max = i_beat.tap_max[TAP_W-1] ? '1 : i_beat.tap_max[TMAG_W-1:0];
    beat_k     = i_ctx[i_beat.job.ctx].k;
    beat_r_lim = i_ctx[i_beat.job.ctx].xt_range;
    if (beat_r_lim > XR_MAX) begin
      beat_r_lim = XR_MAX;
    end

    // zoom pair p is window p / 16, bins 2 (p % 16) and 2 (p % 16) + 1
    beat_win       = job_zoom ? i_beat.pair[DBIN_W-1+:WIN_W] : '0;
    beat_half      = i_beat.pair[DBIN_W-2:0];
    beat_plan      = i_plan[i_beat.job.bank][i_beat.job.ch];
    beat_win_valid = !job_zoom || ((beat_win < WIN_W'(ZOOM_WINDOWS)) && beat_plan[beat_win].valid);

    // A disabled channel's bins take no part, so its list and plan stay
    // empty as for a dropped job.
    beat_chan_en   = i_ctx_chan_en[i_beat.job.ctx][i_beat.job.ch[CHAN_W-1:0]];
    beat_use       = (job_coarse || job_zoom) && !i_beat.job.drop && beat_chan_en && beat_win_valid;
  end

  // ==========================================================================
  // Job table
  // ==========================================================================

  pk_job_t   [1:0] job_r;
  pk_limit_t [1:0] limit_r;

  always_ff @(posedge i_clk) begin
    if (accept && first) begin
      job_r[tag_r].job <= i_beat.job;
      job_r[tag_r].shots    <= job_zoom ? i_ctx[i_beat.job.ctx].shots_zoom
          : i_ctx[i_beat.job.ctx].shots_coarse;
      job_r[tag_r].r_lim <= beat_r_lim;
      limit_r[tag_r].k_sq <= KSQ_W'(beat_k) * KSQ_W'(beat_k);
      limit_r[tag_r].t_max <= beat_t_max;
      limit_r[tag_r].energy <= i_beat.energy;
      for (int w = 0; w < ZOOM_WINDOWS; w++) begin
        job_r[tag_r].starts[w] <= beat_plan[w].start;
      end
    end
    if (accept && i_beat.last) begin
      job_r[tag_r].double_talk <= i_beat.double_talk;
    end
  end

  assign o_limit    = limit_r;
  assign o_list_job = job_r[i_list_tag];

  // ==========================================================================
  // Stage A : input register
  // ==========================================================================

  logic                 a_valid_r;
  logic                 a_use_r;
  logic  [  PAIR_W-1:0] a_pair_r;
  mf_t   [         1:0] a_mf_r;
  base_t [         1:0] a_base_r;
  live_t [         1:0] a_live_r;
  logic  [         1:0] a_nodata_r;
  logic  [         1:0] a_sat_r;
  logic  [         1:0] a_inner_r;
  logic                 a_last_r;
  logic                 a_tag_r;
  logic                 a_zoom_r;
  logic  [   WIN_W-1:0] a_win_r;
  logic  [RADIUS_W-1:0] a_radius_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
      a_last_r  <= 1'b0;
    end else if (advance) begin
      a_valid_r <= accept;
      a_last_r  <= accept && i_beat.last;
    end
  end

  // Zoom bins 0 and 31 of a window take part in the suppression of their
  // neighbours but are never peaks themselves.
  always_ff @(posedge i_clk) begin
    if (advance) begin
      a_use_r      <= beat_use;
      a_pair_r     <= i_beat.pair;
      a_mf_r       <= i_beat.mf;
      a_base_r     <= i_beat.base;
      a_live_r     <= i_beat.live;
      a_nodata_r   <= i_beat.nodata;
      a_sat_r      <= i_beat.sat;
      a_inner_r[0] <= !job_zoom || (beat_half != '0);
      a_inner_r[1] <= !job_zoom || (beat_half != '1);
      a_tag_r      <= tag_r;
      a_zoom_r     <= job_zoom;
      a_win_r      <= beat_win;
      a_radius_r   <= beat_radius;
    end
  end

  // ==========================================================================
  // Stage B : bins that take part
  // ==========================================================================

  pk_bin_t [         1:0] b_bin_r;
  logic    [  PAIR_W-1:0] b_pair_r;
  logic                   b_last_r;
  logic                   b_tag_r;
  logic                   b_zoom_r;
  logic    [   WIN_W-1:0] b_win_r;
  logic    [RADIUS_W-1:0] b_radius_r;
  pk_bin_t [         1:0] b_bin_nxt;

  always_comb begin
    for (int x = 0; x < 2; x++) begin
      b_bin_nxt[x].f     = a_mf_r[x];
      b_bin_nxt[x].part  = a_valid_r && a_use_r && !a_nodata_r[x];
      b_bin_nxt[x].inner = a_inner_r[x];
      b_bin_nxt[x].live  = a_live_r[x];
      b_bin_nxt[x].base  = a_base_r[x];
      b_bin_nxt[x].sat   = a_sat_r[x];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_bin_r[0].part <= 1'b0;
      b_bin_r[1].part <= 1'b0;
      b_last_r        <= 1'b0;
    end else if (advance) begin
      b_bin_r[0].part <= b_bin_nxt[0].part;
      b_bin_r[1].part <= b_bin_nxt[1].part;
      b_last_r        <= a_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int x = 0; x < 2; x++) begin
        b_bin_r[x].f     <= b_bin_nxt[x].f;
        b_bin_r[x].inner <= b_bin_nxt[x].inner;
        b_bin_r[x].live  <= b_bin_nxt[x].live;
        b_bin_r[x].base  <= b_bin_nxt[x].base;
        b_bin_r[x].sat   <= b_bin_nxt[x].sat;
      end
      b_pair_r   <= a_pair_r;
      b_tag_r    <= a_tag_r;
      b_zoom_r   <= a_zoom_r;
      b_win_r    <= a_win_r;
      b_radius_r <= a_radius_r;
    end
  end

  // ==========================================================================
  // Window steps
  // ==========================================================================

  // The end of a job may leave the window only when the echo unit is free
  // for its list.
  assign hold         = i_window_last && (i_echo_busy || i_keep_busy);

  // window side
  assign o_advance    = advance;
  assign o_radius     = b_radius_r;
  assign o_bin        = b_bin_r;
  assign o_pair       = b_pair_r;
  assign o_tag        = b_tag_r;
  assign o_zoom       = b_zoom_r;
  assign o_win        = b_win_r;
  assign o_last       = b_last_r;
  assign o_cand_valid = advance && i_window_cand;
  assign o_end        = advance && i_window_last;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // upstream holds a beat until it is taken
  a_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && !o_ready) |=> (i_valid && $stable(i_beat)));

  a_no_take_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_ready);

  a_first_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && first && (job_coarse || job_zoom)) |-> (i_beat.pair == '0));

  a_last_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && job_coarse) |-> (i_beat.last == (i_beat.pair == PAIR_LAST)));

  a_last_zoom_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && job_zoom) |-> (i_beat.last == (i_beat.pair == ZPAIR_LAST)));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> (int'(i_beat.job.ch) < NUM_CH));

  // the plan of an open zoom job is written in an earlier period
  logic   open_zoom;
  zplan_t open_plan;

  assign open_zoom = (job_r[tag_r].job.kind == JOB_ZOOM);
  assign open_plan = i_plan[job_r[tag_r].job.bank][job_r[tag_r].job.ch];

  a_plan_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (in_job_r && open_zoom && !(accept && i_beat.last)) |=> $stable(open_plan));

  a_list_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_list_load |-> !i_echo_busy);
`endif
// verilog_format: on

endmodule

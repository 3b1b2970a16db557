// ============================================================================
// bk_xtalk_stream.sv : residual stream and freeze detectors
// ============================================================================

module bk_xtalk_stream
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
#(
    parameter int NUM_CH   = 32,
    parameter int D_ADDR_W = $clog2(NUM_CH * SAMPLES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // column parameters
    input logic        [XT_R_W-1:0] i_range,
    input logic        [       2:0] i_pre_log2,
    input logic        [   KQ2_W:0] i_kq2_twice,
    input logic        [ KQ2_W+2:0] i_kq2_eight,
    input logic                     i_dt_on,
    input logic signed [      24:0] i_dt_thr,
    input logic                     i_ref_ok,

    input  logic      i_valid,
    output logic      o_ready,
    input  lam_beat_t i_beat,

    output logic     o_valid,
    input  logic     i_ready,
    output xt_beat_t o_beat,

    output logic o_ref_take,

    // prediction
    output logic               o_pred_start,
    output logic    [CH_W-1:0] o_pred_ch,
    input  logic               i_y_ready,
    input  lambda_t            i_y         [SAMPLES],

    // d values for the batch
    output logic [1:0]               o_d_wr_en,
    output logic [1:0][D_ADDR_W-1:0] o_d_wr_addr,
    output logic [1:0][     D_W-1:0] o_d_wr_data,

    // column end
    output logic              o_col_end,
    output logic              o_col_drop,
    output logic              o_col_no_ref,
    output logic [NUM_CH-1:0] o_fired
);

  // ==========================================================================
  // Input and pipeline enable
  // ==========================================================================

  localparam logic [PAIR_W-1:0] RANGE_PAIR0 = PAIR_W'(unsigned'(PRE_PAIR_END));
  localparam logic [PAIR_W-1:0] ZOOM_LAST = PAIR_W'(unsigned'(ZOOM_PAIRS - 1));
  localparam int EL_W = LAMBDA_W + LIVE_W;
  localparam int M_W = EL_W + 1;
  localparam int MU_BITS = 27;  // a positive M is below 2^27
  localparam int KL_W = KQ2_W + 3 + LIVE_W;
  localparam int RHS_W = KL_W + BASE_W;
  localparam int SQ_W = 2 * MU_BITS;
  localparam int SPLIT = 14;

  typedef struct packed {
    job_t              job;
    logic [PAIR_W-1:0] pair;
    live_t [1:0]       live;
    logic [1:0]        nodata;
    logic [1:0]        sat;
    logic              last;
  } carry_t;

  logic skid_full;
  logic advance;
  logic beat_ok;
  logic take;

  assign advance = !skid_full;

  always_comb begin
    unique case (i_beat.job.kind)
      JOB_REF:    beat_ok = (i_beat.pair != '0) || i_ref_ok;
      JOB_COARSE: beat_ok = (i_beat.pair < RANGE_PAIR0) || i_beat.job.drop || i_y_ready;
      default:    beat_ok = 1'b1;
    endcase
  end

  assign o_ready = i_rst_n && advance && beat_ok;
  assign take = i_valid && o_ready;
  assign o_ref_take = take && i_beat.job.kind == JOB_REF;
  assign o_pred_start = take && i_beat.job.kind == JOB_COARSE && i_beat.pair == '0
                        && !i_beat.job.drop;
  assign o_pred_ch = i_beat.job.ch;

  // ==========================================================================
  // Stage 0: input register
  // ==========================================================================

  // Zoom beats share the pipeline with the range pairs of coarse jobs. They
  // get no prediction, write no d value and never reach the detectors.
  logic      s0_valid_r;
  lam_beat_t s0_beat_r;
  logic      s0_zoom;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else if (advance) begin
      s0_valid_r <= take && ((i_beat.job.kind == JOB_COARSE && i_beat.pair >= RANGE_PAIR0)
                             || i_beat.job.kind == JOB_ZOOM);
    end
  end

  assign s0_zoom = (s0_beat_r.job.kind == JOB_ZOOM);

  always_ff @(posedge i_clk) begin
    if (advance) s0_beat_r <= i_beat;
  end

  // ==========================================================================
  // Stage 1: ambient and prediction lookup
  // ==========================================================================

  amb_t                   ambient;
  amb_t                   zoom_ambient;
  logic    [AMB_W:0]      ambient_biased;
  carry_t                 s0_carry;
  logic    [    1:0][9:0] s0_bin;
  logic    [    1:0]      s0_in_range;
  lambda_t [    1:0]      s0_y;

  assign ambient_biased = {1'b0, s0_beat_r.amb_sum}
                          + ((i_pre_log2 == '0) ? '0 : (AMB_W + 1)'(1) << (i_pre_log2 - 1'b1));
  assign ambient = AMB_W'(ambient_biased >> i_pre_log2);

  // zoom bins are one eighth of a coarse bin
  assign zoom_ambient = AMB_W'(({1'b0, ambient} + (AMB_W + 1)'(4)) >> 3);

  always_comb begin
    s0_carry.job    = s0_beat_r.job;
    s0_carry.pair   = s0_zoom ? s0_beat_r.pair : s0_beat_r.pair - RANGE_PAIR0;
    s0_carry.live   = s0_beat_r.live;
    s0_carry.nodata = s0_beat_r.nodata;
    s0_carry.sat    = s0_beat_r.sat;
    s0_carry.last   = s0_beat_r.last;
    for (int h = 0; h < 2; h++) begin
      s0_bin[h]      = {s0_carry.pair, 1'b0} | 10'(h);
      s0_in_range[h] = (s0_bin[h] < 10'(i_range)) && !s0_beat_r.job.drop && !s0_zoom;
      s0_y[h]        = s0_in_range[h] ? i_y[s0_bin[h][SAMPLE_W-1:0]] : '0;
    end
  end

  logic          s1_valid_r;
  carry_t        s1_carry_r;
  amb_t          s1_ambient_r;
  lambda_t [1:0] s1_lambda_r;
  lambda_t [1:0] s1_y_r;
  logic    [1:0] s1_in_range_r;
  sample_t [1:0] s1_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (advance) begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s1_carry_r    <= s0_carry;
      s1_ambient_r  <= s0_zoom ? zoom_ambient : ambient;
      s1_lambda_r   <= s0_beat_r.lambda;
      s1_y_r        <= s0_y;
      s1_in_range_r <= s0_in_range;
      for (int h = 0; h < 2; h++) s1_bin_r[h] <= s0_bin[h][SAMPLE_W-1:0];
    end
  end

  // ==========================================================================
  // Stage 2: residual and base
  // ==========================================================================

  localparam int E_DIFF_W = D_W + 1;

  logic signed [D_W-1:0] s1_d      [2];
  lambda_t     [    1:0] s1_resid;
  base_t       [    1:0] s1_base;
  logic        [    1:0] s1_detect;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic signed [E_DIFF_W-1:0] diff;
      logic        [     AMB_W:0] base_sum;
      s1_d[h] = D_W'($signed(s1_lambda_r[h])) - $signed({2'b0, s1_ambient_r});
      diff    = E_DIFF_W'($signed(s1_d[h])) - E_DIFF_W'($signed(s1_y_r[h]));
      if (s1_carry_r.nodata[h]) begin
        s1_resid[h] = '0;
      end else if (diff[E_DIFF_W-1:LAMBDA_W-1] == '0 || diff[E_DIFF_W-1:LAMBDA_W-1] == '1) begin
        s1_resid[h] = lambda_t'(diff[LAMBDA_W-1:0]);
      end else begin
        s1_resid[h] = diff[E_DIFF_W-1] ? lambda_t'(16'h8000) : lambda_t'(16'h7fff);
      end
      base_sum = {1'b0, s1_ambient_r}
                 + (s1_y_r[h][LAMBDA_W-1] ? '0 : (AMB_W + 1)'(s1_y_r[h][LAMBDA_W-2:0]));
      s1_base[h] = (base_sum > (AMB_W + 1)'(16'hffff)) ? 16'hffff : base_t'(base_sum);
      s1_detect[h] = s1_in_range_r[h] && !s1_carry_r.nodata[h];
    end
  end

  // the batch reads d for the first R bins of every channel
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      o_d_wr_en[h]   = s1_valid_r && advance && s1_in_range_r[h];
      o_d_wr_addr[h] = D_ADDR_W'(SAMPLES * int'(s1_carry_r.job.ch) + int'(s1_bin_r[h]));
      o_d_wr_data[h] = s1_carry_r.nodata[h] ? '0 : s1_d[h];
    end
  end

  logic          s2_valid_r;
  carry_t        s2_carry_r;
  lambda_t [1:0] s2_resid_r;
  base_t   [1:0] s2_base_r;
  logic    [1:0] s2_detect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else if (advance) begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s2_carry_r  <= s1_carry_r;
      s2_resid_r  <= s1_resid;
      s2_base_r   <= s1_base;
      s2_detect_r <= s1_detect;
    end
  end

  // ==========================================================================
  // Stage 3: count-domain products and double talk
  // ==========================================================================

  localparam int TALK_W = 25;  // dt_gain * x_max

  logic [1:0] s2_talk;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      s2_talk[h] = s2_detect_r[h] && i_dt_on &&
          ((TALK_W'($signed(s2_resid_r[h])) <<< 4) > i_dt_thr);
    end
  end

  logic                             s3_valid_r;
  carry_t                           s3_carry_r;
  lambda_t     [     1:0]           s3_resid_r;
  base_t       [     1:0]           s3_base_r;
  logic        [     1:0]           s3_detect_r;
  logic        [     1:0]           s3_talk_r;
  logic signed [EL_W-1:0]           s3_excess_r [2];
  logic        [     1:0][KL_W-1:0] s3_kl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else if (advance) begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s3_carry_r  <= s2_carry_r;
      s3_resid_r  <= s2_resid_r;
      s3_base_r   <= s2_base_r;
      s3_detect_r <= s2_detect_r;
      s3_talk_r   <= s2_talk;
      for (int h = 0; h < 2; h++) begin
        s3_excess_r[h] <= $signed(s2_resid_r[h]) * $signed({1'b0, s2_carry_r.live[h]});
        s3_kl_r[h]     <= KL_W'(i_kq2_eight) * KL_W'(s2_carry_r.live[h]);
      end
    end
  end

  // ==========================================================================
  // Stage 4: margin and bound
  // ==========================================================================

  logic                               s4_valid_r;
  carry_t                             s4_carry_r;
  lambda_t     [    1:0]              s4_resid_r;
  base_t       [    1:0]              s4_base_r;
  logic        [    1:0]              s4_detect_r;
  logic        [    1:0]              s4_talk_r;
  logic        [    1:0]              s4_positive_r;
  logic        [    1:0][MU_BITS-1:0] s4_margin_r;
  logic        [    1:0][  RHS_W-1:0] s4_bound_r;

  logic signed [M_W-1:0]              s3_margin     [2];

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      s3_margin[h] = M_W'(s3_excess_r[h]) - M_W'($signed({1'b0, i_kq2_twice}));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else if (advance) begin
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s4_carry_r  <= s3_carry_r;
      s4_resid_r  <= s3_resid_r;
      s4_base_r   <= s3_base_r;
      s4_detect_r <= s3_detect_r;
      s4_talk_r   <= s3_talk_r;
      for (int h = 0; h < 2; h++) begin
        s4_positive_r[h] <= (s3_margin[h] > 0);
        s4_margin_r[h]   <= s3_margin[h][MU_BITS-1:0];
        s4_bound_r[h]    <= RHS_W'(s3_kl_r[h]) * RHS_W'(s3_base_r[h]);
      end
    end
  end

  // ==========================================================================
  // Stage 5: margin squared in three partial products
  // ==========================================================================

  localparam int HI_W = MU_BITS - SPLIT;

  logic                          s5_valid_r;
  carry_t                        s5_carry_r;
  lambda_t [1:0]                 s5_resid_r;
  base_t   [1:0]                 s5_base_r;
  logic    [1:0]                 s5_detect_r;
  logic    [1:0]                 s5_talk_r;
  logic    [1:0]                 s5_positive_r;
  logic    [1:0][     RHS_W-1:0] s5_bound_r;
  logic    [1:0][    2*HI_W-1:0] s5_high_r;
  logic    [1:0][HI_W+SPLIT-1:0] s5_cross_r;
  logic    [1:0][   2*SPLIT-1:0] s5_low_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else if (advance) begin
      s5_valid_r <= s4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      s5_carry_r    <= s4_carry_r;
      s5_resid_r    <= s4_resid_r;
      s5_base_r     <= s4_base_r;
      s5_detect_r   <= s4_detect_r;
      s5_talk_r     <= s4_talk_r;
      s5_positive_r <= s4_positive_r;
      s5_bound_r    <= s4_bound_r;
      for (int h = 0; h < 2; h++) begin
        s5_high_r[h]  <= (2*HI_W)'(s4_margin_r[h][MU_BITS-1:SPLIT])
                         * (2*HI_W)'(s4_margin_r[h][MU_BITS-1:SPLIT]);
        s5_cross_r[h] <= (HI_W+SPLIT)'(s4_margin_r[h][MU_BITS-1:SPLIT])
                         * (HI_W+SPLIT)'(s4_margin_r[h][SPLIT-1:0]);
        s5_low_r[h]   <= (2*SPLIT)'(s4_margin_r[h][SPLIT-1:0])
                         * (2*SPLIT)'(s4_margin_r[h][SPLIT-1:0]);
      end
    end
  end

  // ==========================================================================
  // Detection and output beat
  // ==========================================================================

  logic     [1:0] hit;
  logic           job_fired_r;
  logic           talk_out;
  logic           s5_coarse;
  xt_beat_t       result;
  logic           push;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      logic [SQ_W-1:0] square;
      square = (SQ_W'(s5_high_r[h]) << (2 * SPLIT)) + (SQ_W'(s5_cross_r[h]) << (SPLIT + 1))
               + SQ_W'(s5_low_r[h]);
      hit[h] = s5_detect_r[h]
               && (s5_talk_r[h] || (s5_positive_r[h] && square > SQ_W'(s5_bound_r[h])));
    end
  end

  assign s5_coarse = (s5_carry_r.job.kind == JOB_COARSE);
  assign talk_out  = s5_coarse && !s5_carry_r.job.drop
                     && ((s5_carry_r.pair != '0 && job_fired_r) || hit != '0);
  assign push = s5_valid_r && advance;

  always_comb begin
    result.job         = s5_carry_r.job;
    result.pair        = s5_carry_r.pair;
    result.resid       = s5_resid_r;
    result.base        = s5_base_r;
    result.live        = s5_carry_r.live;
    result.nodata      = s5_carry_r.nodata;
    result.sat         = s5_carry_r.sat;
    result.double_talk = talk_out;
    result.last        = s5_carry_r.last;
  end

  logic [NUM_CH-1:0] fired_r;

  // zoom jobs leave the detector results and the column end alone
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_fired_r  <= 1'b0;
      fired_r      <= '0;
      o_col_end    <= 1'b0;
      o_col_drop   <= 1'b0;
      o_col_no_ref <= 1'b0;
    end else begin
      o_col_end <= push && s5_coarse && s5_carry_r.last && s5_carry_r.job.col_last;
      if (push && s5_coarse) begin
        job_fired_r <= talk_out;
        if (s5_carry_r.last && int'(s5_carry_r.job.ch) < NUM_CH) begin
          fired_r[s5_carry_r.job.ch[$clog2(NUM_CH)-1:0]] <= talk_out;
        end
        if (s5_carry_r.last && s5_carry_r.job.col_last) begin
          o_col_drop   <= s5_carry_r.job.drop;
          o_col_no_ref <= s5_carry_r.job.no_ref;
        end
      end
    end
  end

  assign o_fired = fired_r;

  // ==========================================================================
  // Skid buffer
  // ==========================================================================

  bk_skid #(
      .T(xt_beat_t)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (result),
      .o_full (skid_full),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_beat)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  known_job_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_beat.job.kind inside {JOB_REF, JOB_COARSE, JOB_ZOOM})
  else $error("unknown job kind");

  zoom_beats_stay_out_of_the_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s1_valid_r && s1_carry_r.job.kind == JOB_ZOOM |-> s1_in_range_r == '0)
  else $error("zoom beat reached the prediction or the d store");

  input_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(i_beat))
  else $error("input beat changed while stalled");

  output_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_beat))
  else $error("output beat changed while stalled");

  prediction_read_when_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s0_valid_r && s0_in_range != '0 |-> i_y_ready)
  else $error("prediction read before it was written");

  for (genvar h = 0; h < 2; h++) begin : g_margin_checks
    positive_margin_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s3_valid_r && s3_margin[h] > 0 |-> s3_margin[h] < (M_W'(1) <<< MU_BITS))
    else $error("margin wider than the squarer");
  end

  // beat order within a job
  logic [PAIR_W-1:0] expect_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_pair_r <= '0;
    end else if (take) begin
      expect_pair_r <= i_beat.last ? '0 : i_beat.pair + 1'b1;
    end
  end

  beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_beat.pair == expect_pair_r)
  else $error("job beats out of order");

  last_on_final_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_beat.last == (i_beat.pair == ((i_beat.job.kind == JOB_REF)
                                ? PAIR_W'(REF_PAIR_LAST)
                                : ((i_beat.job.kind == JOB_ZOOM)
                                   ? ZOOM_LAST : PAIR_W'(PRE_PAIRS + RANGE_PAIR_LAST)))))
  else $error("last flag misplaced");
`endif
  // verilog_format: on

endmodule

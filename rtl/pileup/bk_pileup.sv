// ============================================================================
// bk_pileup.sv : live-shot count, Coates correction and ambient
// ============================================================================

module bk_pileup
  import bk_pkg::*;
  import bk_pileup_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic                                   i_clk,
    input logic                                   i_rst_n,
    input pileup_ctx_t  [NUM_CTX-1:0]             i_ctx,
    input pileup_chan_t [NUM_CTX-1:0][NUM_CH-1:0] i_chan_ctx,

    input  logic     i_valid,
    output logic     o_ready,
    input  rd_beat_t i_beat,

    output logic      o_valid,
    input  logic      i_ready,
    output lam_beat_t o_beat
);

  // ==========================================================================
  // Pipeline enable
  // ==========================================================================

  // Every stage advances together. The enable depends only on the skid
  // occupancy, so no path runs from i_ready to o_ready. Nothing is taken
  // while the reset is held.
  logic skid_full;
  logic advance;

  assign advance = !skid_full;
  assign o_ready = advance && i_rst_n;

  // ==========================================================================
  // Live-shot count
  // ==========================================================================

  logic            operand_valid;
  pair_tag_t       operand_tag;
  mant_t     [1:0] operand_live;
  mant_t     [1:0] operand_rest;
  logic      [1:0] operand_zero;
  bin_tag_t  [1:0] operand_bin;

  bk_pileup_live #(
      .NUM_CH(NUM_CH)
  ) u_live (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctx     (i_ctx),
      .i_chan_ctx(i_chan_ctx),
      .i_enable  (advance),
      .i_valid   (i_valid),
      .i_beat    (i_beat),
      .o_valid   (operand_valid),
      .o_tag     (operand_tag),
      .o_live    (operand_live),
      .o_rest    (operand_rest),
      .o_zero    (operand_zero),
      .o_bin     (operand_bin)
  );

  // ==========================================================================
  // Log lanes
  // ==========================================================================

  localparam int EVEN_TAG_W = $bits(pair_tag_t) + $bits(bin_tag_t);
  localparam int ODD_TAG_W = $bits(bin_tag_t);

  logic                       lane_valid [2];
  lambda_t                    lane_lambda[2];
  logic      [EVEN_TAG_W-1:0] even_tag;
  logic      [ ODD_TAG_W-1:0] odd_tag;
  pair_tag_t                  result_tag;
  bin_tag_t  [           1:0] result_bin;

  bk_cordic_ln #(
      .TAG_W(EVEN_TAG_W)
  ) u_lane_even (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(advance),
      .i_valid (operand_valid),
      .i_live  (operand_live[0]),
      .i_rest  (operand_rest[0]),
      .i_zero  (operand_zero[0]),
      .i_tag   ({operand_tag, operand_bin[0]}),
      .o_valid (lane_valid[0]),
      .o_lambda(lane_lambda[0]),
      .o_tag   (even_tag)
  );

  bk_cordic_ln #(
      .TAG_W(ODD_TAG_W)
  ) u_lane_odd (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(advance),
      .i_valid (operand_valid),
      .i_live  (operand_live[1]),
      .i_rest  (operand_rest[1]),
      .i_zero  (operand_zero[1]),
      .i_tag   (operand_bin[1]),
      .o_valid (lane_valid[1]),
      .o_lambda(lane_lambda[1]),
      .o_tag   (odd_tag)
  );

  assign {result_tag, result_bin[0]} = even_tag;
  assign result_bin[1]               = odd_tag;

  // ==========================================================================
  // Ambient sum
  // ==========================================================================

  // The pair term is registered first and added at the next push. The beat
  // of pair 32 therefore still sees the term of pair 31 through the total.
  localparam int TERM_W = LAMBDA_W;

  amb_t                   ambient_r;
  amb_t                   ambient_total;
  logic      [TERM_W-1:0] pending_r;
  logic      [TERM_W-1:0] pending_next;
  logic      [TERM_W-1:0] ambient_term  [2];
  logic                   push;
  lam_beat_t              result;

  assign push = advance && lane_valid[0];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ambient_term[b] = result_bin[b].ambient ? {1'b0, lane_lambda[b][LAMBDA_W-2:0]} : '0;
    end
    pending_next  = ambient_term[0] + ambient_term[1];
    ambient_total = ambient_r + amb_t'(pending_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ambient_r <= '0;
      pending_r <= '0;
    end else if (push) begin
      ambient_r <= (result_tag.pair == '0) ? '0 : ambient_total;
      pending_r <= pending_next;
    end
  end

  // ==========================================================================
  // Stored ambient sums
  // ==========================================================================

  // A zoom job runs two periods after the coarse job of its column, in the
  // same bank. Within a period the zoom jobs come first, so a zoom job reads
  // the sum of its own column before the next coarse job of that bank
  // replaces it.
  localparam int CH_SEL_W = $clog2(NUM_CH);

  amb_t                amb_store_r [2][NUM_CH];
  logic                store_write;
  logic                result_zoom;
  logic                result_bank;
  logic [CH_SEL_W-1:0] result_ch;

  assign result_zoom = (result_tag.job.kind == JOB_ZOOM);
  assign result_bank = result_tag.job.bank;
  assign result_ch = result_tag.job.ch[CH_SEL_W-1:0];
  assign store_write = push && (result_tag.job.kind == JOB_COARSE)
                       && (result_tag.pair == AMB_PAIR_U);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < 2; k++) begin
        for (int c = 0; c < NUM_CH; c++) begin
          amb_store_r[k][c] <= '0;
        end
      end
    end else if (store_write) begin
      amb_store_r[result_bank][result_ch] <= ambient_total;
    end
  end

  always_comb begin
    result.job  = result_tag.job;
    result.pair = result_tag.pair;
    result.last = result_tag.last;
    if (result_zoom) begin
      result.amb_sum = amb_store_r[result_bank][result_ch];
    end else begin
      result.amb_sum = (result_tag.pair >= AMB_PAIR_U) ? ambient_total : '0;
    end
    for (int b = 0; b < 2; b++) begin
      result.lambda[b] = lane_lambda[b];
      result.live[b]   = result_bin[b].live;
      result.nodata[b] = result_bin[b].nodata;
      result.sat[b]    = result_bin[b].sat;
    end
  end

  // ==========================================================================
  // Skid buffer
  // ==========================================================================

  bk_skid #(
      .T(lam_beat_t)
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
  a_known_job_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_beat.job.kind inside {JOB_REF, JOB_COARSE, JOB_ZOOM});

  a_stored_channel_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && result_tag.job.kind != JOB_REF |-> int'(result_tag.job.ch) < NUM_CH);

  a_input_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(i_beat));

  a_output_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_beat));

  a_lanes_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_valid[0] == lane_valid[1]);

  // beat order within a job
  logic              expect_start_r;
  seg_e              expect_seg_r;
  logic [PAIR_W-1:0] expect_pair_r;
  logic              in_ref;
  logic              in_zoom;
  seg_e              first_seg;
  seg_e              want_seg;
  logic [PAIR_W-1:0] want_pair;
  logic [PAIR_W-1:0] bin_pairs;
  logic              entry_done;

  assign in_ref     = (i_beat.job.kind == JOB_REF);
  assign in_zoom    = (i_beat.job.kind == JOB_ZOOM);
  assign first_seg  = in_ref ? SEG_BINS : (in_zoom ? SEG_ZENTRY : SEG_SPAN_ENTRY);
  assign want_seg   = expect_start_r ? first_seg : expect_seg_r;
  assign want_pair  = expect_start_r ? '0 : expect_pair_r;
  assign bin_pairs  = in_ref ? REF_PAIRS_U : (in_zoom ? ZOOM_PAIRS_U : BIN_PAIRS_U);
  assign entry_done = (i_beat.seg != SEG_BINS)
                      && (i_beat.pair == (in_zoom ? ZOOM_PAIRS_U : ENTRY_PAIRS_U) - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_start_r <= 1'b1;
      expect_seg_r   <= SEG_SPAN_ENTRY;
      expect_pair_r  <= '0;
    end else if (i_valid && o_ready) begin
      expect_start_r <= i_beat.last;
      if (entry_done) begin
        expect_seg_r  <= (i_beat.seg == SEG_SPAN_ENTRY) ? SEG_GATE_ENTRY : SEG_BINS;
        expect_pair_r <= '0;
      end else begin
        expect_seg_r  <= i_beat.seg;
        expect_pair_r <= i_beat.pair + 1'b1;
      end
    end
  end

  a_beats_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_beat.seg == want_seg && i_beat.pair == want_pair);

  a_last_on_final_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_beat.last == (i_beat.seg == SEG_BINS && i_beat.pair == bin_pairs - 1'b1));

  // a job keeps its descriptor
  job_kind_e       job_kind_r;
  logic [CH_W-1:0] job_ch_r;

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      job_kind_r <= i_beat.job.kind;
      job_ch_r   <= i_beat.job.ch;
    end
  end

  a_job_kind_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !expect_start_r |-> i_beat.job.kind == job_kind_r && i_beat.job.ch == job_ch_r);
`endif
// verilog_format: on

endmodule

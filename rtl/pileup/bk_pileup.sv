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
  // Live-shot count
  // ==========================================================================

  logic            advance;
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

  logic      [1:0] lane_valid;
  lambda_t   [1:0] lane_lambda;
  pair_tag_t       lane_tag;
  bin_tag_t  [1:0] lane_bin;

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
      .o_tag   ({lane_tag, lane_bin[0]})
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
      .o_tag   (lane_bin[1])
  );

  // ==========================================================================
  // Ambient sums and output
  // ==========================================================================

  bk_pileup_ambient #(
      .NUM_CH(NUM_CH)
  ) u_ambient (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_advance   (advance),
      .o_ready     (o_ready),
      .i_lane_valid(lane_valid[0]),
      .i_lambda    (lane_lambda),
      .i_tag       (lane_tag),
      .i_bin       (lane_bin),
      .o_valid     (o_valid),
      .i_ready     (i_ready),
      .o_beat      (o_beat)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_known_job_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid |-> i_beat.job.kind inside {JOB_REF, JOB_COARSE, JOB_ZOOM});

  a_input_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(i_beat));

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

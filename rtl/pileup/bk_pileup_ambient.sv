// ============================================================================
// bk_pileup_ambient.sv : ambient sums, output beat and skid buffer
// ============================================================================

module bk_pileup_ambient
  import bk_pkg::*;
  import bk_pileup_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // common pipeline enable
    output logic o_advance,
    output logic o_ready,

    // results of the two log lanes
    input logic            i_lane_valid,
    input lambda_t   [1:0] i_lambda,
    input pair_tag_t       i_tag,
    input bin_tag_t  [1:0] i_bin,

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

  assign advance   = !skid_full;
  assign o_advance = advance;
  assign o_ready   = advance && i_rst_n;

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

  assign push = advance && i_lane_valid;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      ambient_term[b] = i_bin[b].ambient ? {1'b0, i_lambda[b][LAMBDA_W-2:0]} : '0;
    end
    pending_next  = ambient_term[0] + ambient_term[1];
    ambient_total = ambient_r + amb_t'(pending_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ambient_r <= '0;
      pending_r <= '0;
    end else if (push) begin
      ambient_r <= (i_tag.pair == '0) ? '0 : ambient_total;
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

  assign result_zoom = (i_tag.job.kind == JOB_ZOOM);
  assign result_bank = i_tag.job.bank;
  assign result_ch   = i_tag.job.ch[CH_SEL_W-1:0];
  assign store_write = push && (i_tag.job.kind == JOB_COARSE) && (i_tag.pair == AMB_PAIR_U);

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
    result.job  = i_tag.job;
    result.pair = i_tag.pair;
    result.last = i_tag.last;
    if (result_zoom) begin
      result.amb_sum = amb_store_r[result_bank][result_ch];
    end else begin
      result.amb_sum = (i_tag.pair >= AMB_PAIR_U) ? ambient_total : '0;
    end
    for (int b = 0; b < 2; b++) begin
      result.lambda[b] = i_lambda[b];
      result.live[b]   = i_bin[b].live;
      result.nodata[b] = i_bin[b].nodata;
      result.sat[b]    = i_bin[b].sat;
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
  a_stored_channel_in_build :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push && i_tag.job.kind != JOB_REF |-> int'(i_tag.job.ch) < NUM_CH);

  a_output_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_beat));
`endif
// verilog_format: on

endmodule

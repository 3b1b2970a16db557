// ============================================================================
// bk_peak.sv : coarse and zoom detection, zoom planner and echo items
// ============================================================================

module bk_peak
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

    output zplan_t [1:0][NUM_CH-1:0] o_plan,

    output logic     o_item_valid,
    input  logic     i_item_ready,
    output pk_item_t o_item
);

  // ==========================================================================
  // Input handshake, job table and window input
  // ==========================================================================

  logic                       advance;
  logic      [  RADIUS_W-1:0] stage_radius;
  pk_bin_t   [           1:0] stage_bin;
  logic      [    PAIR_W-1:0] stage_pair;
  logic                       stage_tag;
  logic                       stage_zoom;
  logic      [     WIN_W-1:0] stage_win;
  logic                       stage_last;
  logic                       cand_take;
  logic                       window_end;
  pk_limit_t [           1:0] limit;
  pk_job_t                    list_job;

  logic                       cand_valid;
  pk_cand_t                   cand;
  logic                       cand_tag;
  logic                       window_last;

  logic                       list_load;
  logic                       list_tag;
  pk_echo_t  [    ECHOES-1:0] list;
  logic      [ECHO_CNT_W-1:0] list_count;
  logic                       keep_busy;
  logic                       echo_busy;

  bk_peak_intake #(
      .NUM_CH(NUM_CH)
  ) u_intake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (i_ctx),
      .i_ctx_chan_en(i_ctx_chan_en),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_beat       (i_beat),
      .i_plan       (o_plan),
      .o_advance    (advance),
      .o_radius     (stage_radius),
      .o_bin        (stage_bin),
      .o_pair       (stage_pair),
      .o_tag        (stage_tag),
      .o_zoom       (stage_zoom),
      .o_win        (stage_win),
      .o_last       (stage_last),
      .i_window_cand(cand_valid),
      .i_window_last(window_last),
      .o_cand_valid (cand_take),
      .o_end        (window_end),
      .o_limit      (limit),
      .i_keep_busy  (keep_busy),
      .i_echo_busy  (echo_busy),
      .i_list_load  (list_load),
      .i_list_tag   (list_tag),
      .o_list_job   (list_job)
  );

  // ==========================================================================
  // Suppression window
  // ==========================================================================

  bk_peak_nms u_nms (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_advance   (advance),
      .i_radius    (stage_radius),
      .i_bin       (stage_bin),
      .i_pair      (stage_pair),
      .i_tag       (stage_tag),
      .i_zoom      (stage_zoom),
      .i_win       (stage_win),
      .i_last      (stage_last),
      .o_cand_valid(cand_valid),
      .o_cand      (cand),
      .o_tag       (cand_tag),
      .o_last      (window_last)
  );

  // ==========================================================================
  // Threshold and list
  // ==========================================================================

  bk_peak_keep u_keep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cand_valid(cand_take),
      .i_cand      (cand),
      .i_end       (window_end),
      .i_tag       (cand_tag),
      .i_limit     (limit),
      .o_load      (list_load),
      .o_load_tag  (list_tag),
      .o_list      (list),
      .o_count     (list_count),
      .o_busy      (keep_busy)
  );

  // ==========================================================================
  // Plan and items
  // ==========================================================================

  bk_peak_echo #(
      .NUM_CH(NUM_CH)
  ) u_echo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (list_load),
      .i_list      (list),
      .i_count     (list_count),
      .i_job       (list_job),
      .o_busy      (echo_busy),
      .o_plan      (o_plan),
      .o_item_valid(o_item_valid),
      .i_item_ready(i_item_ready),
      .o_item      (o_item)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  localparam int CHAN_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;

  a_no_echo_when_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && (o_item.kind == ITEM_CAND))
      |-> i_ctx_chan_en[o_item.job.ctx][o_item.job.ch[CHAN_W-1:0]])
  else $error("echo of a channel disabled in its context");
`endif
  // verilog_format: on

endmodule

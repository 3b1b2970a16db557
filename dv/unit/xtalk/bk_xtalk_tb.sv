// ============================================================================
// bk_xtalk_tb.sv : canceller on the MAC arbiter for unit tests
// ============================================================================

module bk_xtalk_tb
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32,
    parameter int LANES  = 32
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  xtalk_ctx_t  [NUM_CTX-1:0]             i_ctx,
    input  logic        [NUM_CTX-1:0][NUM_CH-1:0] i_ctx_chan_en,
    input  logic                                  i_valid,
    output logic                                  o_ready,
    input  lam_beat_t                             i_beat,
    output logic                                  o_valid,
    input  logic                                  i_ready,
    output xt_beat_t                              o_beat,
    input  logic                                  i_cal,
    input  logic        [  CAL_W-1:0]             i_cal_cols,
    output logic                                  o_cal_pending,
    output logic                                  o_calibrated,
    output logic                                  o_cal_busy,
    output logic                                  o_cal_done,
    input  logic                                  i_wsel_write,
    input  logic        [   CH_W-1:0]             i_wsel_ch,
    input  logic        [        3:0]             i_wsel_tap,
    output logic signed [    W_W-1:0]             o_wdata,
    output logic                                  o_wdata_valid,
    output logic                                  o_busy,
    output logic                                  o_mac_valid,
    output logic                                  o_weight_write,
    input  logic                                  i_load
);

  localparam int BEATS = 32 / LANES;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // ==========================================================================
  // Canceller
  // ==========================================================================

  logic                                       xt_mac_valid;
  logic                                       xt_mac_ready;
  mac_ctl_t                                   xt_mac_ctl;
  logic signed [    LANES-1:0][         15:0] xt_mac_a;
  logic signed [    LANES-1:0][         15:0] xt_mac_b;
  logic        [          1:0][          1:0] arb_valid;
  logic        [MAC_TAG_W-1:0]                arb_tag;
  logic signed [    LANES-1:0][MAC_ACC_W-1:0] arb_lane;
  logic signed [          1:0][         39:0] arb_sum;

  bk_xtalk #(
      .NUM_CH(NUM_CH),
      .LANES (LANES)
  ) u_xtalk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (i_ctx),
      .i_ctx_chan_en(i_ctx_chan_en),
      .i_valid      (i_valid),
      .o_ready      (o_ready),
      .i_beat       (i_beat),
      .o_valid      (o_valid),
      .i_ready      (i_ready),
      .o_beat       (o_beat),
      .o_mac_valid  (xt_mac_valid),
      .i_mac_ready  (xt_mac_ready),
      .o_mac_ctl    (xt_mac_ctl),
      .o_mac_a      (xt_mac_a),
      .o_mac_b      (xt_mac_b),
      .i_mac_valid  (arb_valid[1]),
      .i_mac_tag    (arb_tag),
      .i_mac_lane   (arb_lane),
      .i_mac_sum    (arb_sum),
      .i_cal        (i_cal),
      .i_cal_cols   (i_cal_cols),
      .o_cal_pending(o_cal_pending),
      .o_calibrated (o_calibrated),
      .o_cal_busy   (o_cal_busy),
      .o_cal_done   (o_cal_done),
      .i_wsel_write (i_wsel_write),
      .i_wsel_ch    (i_wsel_ch),
      .i_wsel_tap   (i_wsel_tap),
      .o_wdata      (o_wdata),
      .o_wdata_valid(o_wdata_valid),
      .o_busy       (o_busy)
  );

  // The write strobe of the weight store has no port, so the reset tests
  // watch it through a hierarchical reference.
  assign o_weight_write = u_xtalk.wr_en;

  // ==========================================================================
  // Other client
  // ==========================================================================

  // Client 0 stands in for the matched filter with sequences of BEATS beats
  // of zero operands, offered without gaps while i_load is high.
  logic                  load_valid;
  logic                  load_ready;
  logic     [BEAT_W-1:0] load_beat_r;
  logic     [BEAT_W-1:0] load_beat_nxt;
  mac_ctl_t              load_ctl;

  assign load_valid = i_load || (load_beat_r != '0);

  // The stand-in client only takes array time, so its results are dropped.
  logic load_result_unused;
  assign load_result_unused = |arb_valid[0];

  always_comb begin
    load_ctl       = '0;
    load_ctl.first = (load_beat_r == '0) ? 2'b11 : 2'b00;
    load_ctl.last  = (load_beat_r == BEAT_W'(BEATS - 1)) ? 2'b11 : 2'b00;
    load_beat_nxt  = load_beat_r;
    if (load_valid && load_ready) begin
      load_beat_nxt = (load_beat_r == BEAT_W'(BEATS - 1)) ? '0 : load_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_beat_r <= '0;
    end else begin
      load_beat_r <= load_beat_nxt;
    end
  end

  // ==========================================================================
  // MAC arbiter and array
  // ==========================================================================

  logic        [1:0]                  arb_req;
  logic        [1:0]                  arb_ready;
  mac_ctl_t    [1:0]                  arb_ctl;
  logic signed [1:0][LANES-1:0][15:0] arb_a;
  logic signed [1:0][LANES-1:0][15:0] arb_b;

  assign arb_req      = {xt_mac_valid, load_valid};
  assign arb_ctl      = {xt_mac_ctl, load_ctl};
  assign arb_a        = {xt_mac_a, {LANES{16'sd0}}};
  assign arb_b        = {xt_mac_b, {LANES{16'sd0}}};
  assign xt_mac_ready = arb_ready[1];
  assign o_mac_valid  = xt_mac_valid;
  assign load_ready   = arb_ready[0];

  bk_mac_arb #(
      .LANES(LANES)
  ) u_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arb_req),
      .o_ready(arb_ready),
      .i_ctl  (arb_ctl),
      .i_a    (arb_a),
      .i_b    (arb_b),
      .o_valid(arb_valid),
      .o_tag  (arb_tag),
      .o_lane (arb_lane),
      .o_sum  (arb_sum)
  );

endmodule

// ============================================================================
// tb_mfilt.sv : matched filter on the shared MAC array
// ============================================================================

module tb_mfilt
  import bk_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CTX*$bits(mfilt_ctx_t)-1:0] i_ctx,

    // residual stream in
    input  logic                   i_valid,
    output logic                   o_ready,
    input  logic [$bits(xt_beat_t)-1:0] i_beat,

    // filtered stream out
    output logic                   o_valid,
    input  logic                   i_ready,
    output logic [$bits(mf_beat_t)-1:0] o_beat,

    // second client of the array, driven by the test
    input  logic                             i_other_valid,
    output logic                             o_other_ready,
    input  logic [      $bits(mac_ctl_t)-1:0] i_other_ctl,
    input  logic [          LANES*MAC_A_W-1:0] i_other_a,
    input  logic [          LANES*MAC_A_W-1:0] i_other_b,
    output logic [                        1:0] o_other_valid,
    output logic [                 MAC_TAG_W-1:0] o_tag,
    output logic [      LANES*MAC_ACC_W-1:0] o_lane,
    output logic [2*(MAC_ACC_W+4)-1:0] o_sum
);

  // ==========================================================================
  // Client wiring
  // ==========================================================================

  logic            [      1:0]                                        arb_valid;
  logic            [      1:0]                                        arb_ready;
  mac_ctl_t        [      1:0]                                        arb_ctl;
  logic signed     [      1:0][LANES-1:0][MAC_A_W-1:0]                arb_a;
  logic signed     [      1:0][LANES-1:0][MAC_A_W-1:0]                arb_b;
  logic            [      1:0][      1:0]                             arb_res_valid;
  logic            [MAC_TAG_W-1:0]                                    arb_tag;
  logic signed     [LANES-1:0][MAC_ACC_W-1:0]                         arb_lane;
  logic signed     [      1:0][MAC_ACC_W+4-1:0]                       arb_sum;

  logic                                                               mf_mac_valid;
  mac_ctl_t                                                           mf_mac_ctl;
  logic signed     [LANES-1:0][MAC_A_W-1:0]                           mf_mac_a;
  logic signed     [LANES-1:0][MAC_A_W-1:0]                           mf_mac_b;

  assign arb_valid[0]  = mf_mac_valid;
  assign arb_ctl[0]    = mf_mac_ctl;
  assign arb_a[0]      = mf_mac_a;
  assign arb_b[0]      = mf_mac_b;
  assign arb_valid[1]  = i_other_valid;
  assign arb_ctl[1]    = i_other_ctl;
  assign arb_a[1]      = i_other_a;
  assign arb_b[1]      = i_other_b;
  assign o_other_ready = arb_ready[1];
  assign o_other_valid = arb_res_valid[1];
  assign o_tag         = arb_tag;
  assign o_lane        = arb_lane;
  assign o_sum         = arb_sum;

  // ==========================================================================
  // Units
  // ==========================================================================

  bk_mfilt #(
      .LANES(LANES)
  ) u_mfilt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ctx      (i_ctx),
      .i_valid    (i_valid),
      .o_ready    (o_ready),
      .i_beat     (i_beat),
      .o_valid    (o_valid),
      .i_ready    (i_ready),
      .o_beat     (o_beat),
      .o_mac_valid(mf_mac_valid),
      .i_mac_ready(arb_ready[0]),
      .o_mac_ctl  (mf_mac_ctl),
      .o_mac_a    (mf_mac_a),
      .o_mac_b    (mf_mac_b),
      .i_mac_valid(arb_res_valid[0]),
      .i_mac_tag  (arb_tag),
      .i_mac_sum  (arb_sum)
  );

  bk_mac_arb #(
      .LANES(LANES)
  ) u_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(arb_valid),
      .o_ready(arb_ready),
      .i_ctl  (arb_ctl),
      .i_a    (arb_a),
      .i_b    (arb_b),
      .o_valid(arb_res_valid),
      .o_tag  (arb_tag),
      .o_lane (arb_lane),
      .o_sum  (arb_sum)
  );

endmodule

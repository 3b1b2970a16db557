// ============================================================================
// bk_ingress_count_fv.sv : order and port error counter proof harness
// ============================================================================

module bk_ingress_count_fv
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // TDC ports
    input logic    [NUM_CH-1:0] i_tdc_valid,
    input tstamp_t [NUM_CH-1:0] i_tdc_time,
    input logic                 i_ref_valid,
    input tstamp_t              i_ref_time,

    // shots, contexts and zoom windows
    input logic                                      i_shot_start,
    input shot_t                                     i_shot,
    input ingress_ctx_t  [NUM_CTX-1:0]               i_ctx,
    input ingress_chan_t [NUM_CTX-1:0][  NUM_CH-1:0] i_chan_ctx,
    input zplan_t        [        1:0][  NUM_CH-1:0] i_plan,
    input logic          [        1:0][REF_ZS_W-1:0] i_ref_zs,

    // counter selection and clear
    input logic [5:0] i_cnt_sel,
    input logic       i_cnt_clear
);

  localparam int LANES = NUM_CH + 1;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started;

  bk_reset_start_fv u_start (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .o_started(started)
  );

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                   shot_start;
  shot_t                  shot;
  logic     [ NUM_CH-1:0] offer_valid;
  offer_t   [ NUM_CH-1:0] offer;
  logic     [ NUM_CH-1:0] entry_valid;
  entry_t   [ NUM_CH-1:0] entry;
  logic                   ref_valid;
  ref_upd_t               ref_upd;
  logic     [        1:0] pending;
  logic     [CNT32_W-1:0] cnt_order;
  logic     [CNT32_W-1:0] cnt_port;
  logic                   port_err;

  logic                   unused_outputs;
  assign unused_outputs = ^{
    shot_start, shot, offer_valid, offer, entry_valid, entry, ref_valid, ref_upd, pending,
    cnt_order, cnt_port, port_err
  };

  bk_ingress #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tdc_valid  (i_tdc_valid),
      .i_tdc_time   (i_tdc_time),
      .i_ref_valid  (i_ref_valid),
      .i_ref_time   (i_ref_time),
      .i_shot_start (i_shot_start),
      .i_shot       (i_shot),
      .i_ctx        (i_ctx),
      .i_chan_ctx   (i_chan_ctx),
      .i_plan       (i_plan),
      .i_ref_zs     (i_ref_zs),
      .o_shot_start (shot_start),
      .o_shot       (shot),
      .o_offer_valid(offer_valid),
      .o_offer      (offer),
      .o_entry_valid(entry_valid),
      .o_entry      (entry),
      .o_ref_valid  (ref_valid),
      .o_ref_upd    (ref_upd),
      .o_pending    (pending),
      .i_cnt_sel    (i_cnt_sel),
      .i_cnt_clear  (i_cnt_clear),
      .o_cnt_order  (cnt_order),
      .o_cnt_port   (cnt_port),
      .o_port_err   (port_err)
  );

  // ==========================================================================
  // Counters, every channel lane and the reference lane
  // ==========================================================================

  for (genvar c = 0; c < LANES; c++) begin : g_lane
    bk_count_fv #(
        .CLEAR_KEEPS_STEP(1'b1)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_cnt_clear),
        .i_step (u_dut.order_err[c]),
        .i_count(u_dut.order_count_r[c])
    );

    bk_count_fv #(
        .CLEAR_KEEPS_STEP(1'b1)
    ) u_port (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_cnt_clear),
        .i_step (u_dut.port_err[c]),
        .i_count(u_dut.port_count_r[c])
    );

    // lemma for the induction
    always_comb begin
      if (started) begin
        a_prev_tied :
        assert ((u_dut.order_prev_r[c] == u_order.held_r) && (u_dut.port_prev_r[c] == u_port.held_r));
      end
    end
  end

endmodule

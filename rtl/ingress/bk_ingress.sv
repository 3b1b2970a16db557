// ============================================================================
// bk_ingress.sv : TDC lanes, gating, binning and entry records
// ============================================================================

module bk_ingress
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

    // shot timing from the sequencer
    input logic                                    i_shot_start,
    input shot_t                                   i_shot,
    input ingress_ctx_t  [NUM_CTX-1:0]             i_ctx,
    input ingress_chan_t [NUM_CTX-1:0][NUM_CH-1:0] i_chan_ctx,

    // zoom windows and reference window start, per bank
    input zplan_t [1:0][  NUM_CH-1:0] i_plan,
    input logic   [1:0][REF_ZS_W-1:0] i_ref_zs,

    // to admission, shot marker aligned with the lane outputs
    output logic                o_shot_start,
    output shot_t               o_shot,
    output logic   [NUM_CH-1:0] o_offer_valid,
    output offer_t [NUM_CH-1:0] o_offer,
    output logic   [NUM_CH-1:0] o_entry_valid,
    output entry_t [NUM_CH-1:0] o_entry,

    // to the reference histogram
    output logic     o_ref_valid,
    output ref_upd_t o_ref_upd,

    // items still in flight, per bank
    output logic [1:0] o_pending,

    // error counters, channel 32 selects the reference lane
    input  logic [        5:0] i_cnt_sel,
    input  logic               i_cnt_clear,
    output logic [CNT32_W-1:0] o_cnt_order,
    output logic [CNT32_W-1:0] o_cnt_port,
    output logic               o_port_err
);

  localparam int LANES = NUM_CH + 1;
  localparam int LANE_W = $clog2(LANES);
  localparam int REF = NUM_CH;

  localparam logic [5:0] SEL_CH_END = 6'(NUM_CH);
  localparam logic [5:0] SEL_REF = 6'd32;

  // ==========================================================================
  // Shot marker pipeline
  // ==========================================================================

  // The marker sits in the input register stage together with the events
  // of the trigger cycle, which still belong to the ending shot. The
  // current-shot registers change behind it.
  logic  marker_r;
  shot_t marker_shot_r;
  logic  out_start_r;
  shot_t out_shot_r;
  logic  live_r;
  logic  zoom_r;
  logic  parity_r;
  logic  bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_r    <= 1'b0;
      out_start_r <= 1'b0;
      live_r      <= 1'b0;
      zoom_r      <= 1'b0;
      parity_r    <= 1'b0;
      bank_r      <= 1'b0;
    end else begin
      marker_r    <= i_shot_start;
      out_start_r <= marker_r;
      if (marker_r) begin
        live_r   <= marker_shot_r.live;
        zoom_r   <= marker_shot_r.zoom;
        parity_r <= marker_shot_r.parity;
        bank_r   <= marker_shot_r.bank;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    marker_shot_r <= i_shot;
    out_shot_r    <= marker_shot_r;
  end

  assign o_shot_start = out_start_r;
  assign o_shot       = out_shot_r;

  // ==========================================================================
  // Shot context
  // ==========================================================================

  // The context is selected in the trigger cycle and registered, one cycle
  // ahead of the lane settings, so that no port reaches the limit sums.
  // This relies on the commit rule, which never writes the slot of a live
  // column.
  ingress_ctx_t               ctx_r;
  ingress_chan_t [NUM_CH-1:0] chan_ctx_r;

  always_ff @(posedge i_clk) begin
    ctx_r      <= i_ctx[i_shot.ctx];
    chan_ctx_r <= i_chan_ctx[i_shot.ctx];
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // window start of the shot that the marker starts, zero in coarse shots
  logic [REF_ZS_W-1:0] ref_zs;

  assign ref_zs = marker_shot_r.zoom ? i_ref_zs[marker_shot_r.bank] : '0;

  logic [LANES-1:0]      order_err;
  logic [LANES-1:0]      port_err;
  logic [LANES-1:0][1:0] lane_pending;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_lane
    bk_ingress_lane u_lane (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_tdc_valid  (i_tdc_valid[c]),
        .i_tdc_time   (i_tdc_time[c]),
        .i_live       (live_r),
        .i_zoom       (zoom_r),
        .i_parity     (parity_r),
        .i_bank       (bank_r),
        .i_marker     (marker_r),
        .i_marker_zoom(marker_shot_r.zoom),
        .i_cfg        (chan_ctx_r[c]),
        .i_plan       (i_plan[marker_shot_r.bank][c]),
        .i_hist_start (ctx_r.hist_start),
        .i_dead       (ctx_r.dead_time),
        .o_offer_valid(o_offer_valid[c]),
        .o_offer      (o_offer[c]),
        .o_entry_valid(o_entry_valid[c]),
        .o_entry      (o_entry[c]),
        .o_pending    (lane_pending[c]),
        .o_order_err  (order_err[c]),
        .o_port_err   (port_err[c])
    );
  end

  bk_ingress_ref u_ref (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tdc_valid(i_ref_valid),
      .i_tdc_time (i_ref_time),
      .i_live     (live_r),
      .i_zoom     (zoom_r),
      .i_bank     (bank_r),
      .i_marker   (marker_r),
      .i_enable   (ctx_r.ref_enable),
      .i_ref_start(ctx_r.ref_start),
      .i_ref_zs   (ref_zs),
      .o_ref_valid(o_ref_valid),
      .o_ref_upd  (o_ref_upd),
      .o_pending  (lane_pending[REF]),
      .o_order_err(order_err[REF]),
      .o_port_err (port_err[REF])
  );

  // ==========================================================================
  // Pending items per bank
  // ==========================================================================

  // The marker itself stands for the end records that the lanes are about
  // to push for the ending shot.
  always_comb begin
    o_pending = {2{marker_r && live_r}} & {bank_r, !bank_r};
    for (int c = 0; c < LANES; c++) begin
      o_pending = o_pending | lane_pending[c];
    end
  end

  // ==========================================================================
  // Error counters
  // ==========================================================================

  logic [  LANES-1:0][CNT32_W-1:0] order_count_r;
  logic [  LANES-1:0][CNT32_W-1:0] port_count_r;
  logic [  LANES-1:0]              order_inc;
  logic [  LANES-1:0]              port_inc;
  logic [  LANES-1:0]              order_prev_r;
  logic [  LANES-1:0]              port_prev_r;
  logic [CNT32_W-1:0]              order_read_r;
  logic [CNT32_W-1:0]              port_read_r;
  logic                            port_err_r;
  logic                            err_prev_r;

  // The clear pulse comes one cycle after its write. It restarts every
  // counter from the errors of the write cycle and its own, counted whatever
  // the saturation, and the read registers show the errors of the write cycle
  // as a clear at the end of the write would.
  always_comb begin
    for (int c = 0; c < LANES; c++) begin
      order_inc[c] = order_err[c] && (i_cnt_clear || (order_count_r[c] != '1));
      port_inc[c]  = port_err[c] && (i_cnt_clear || (port_count_r[c] != '1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_count_r <= '0;
      port_count_r  <= '0;
      order_prev_r  <= '0;
      port_prev_r   <= '0;
      port_err_r    <= 1'b0;
      err_prev_r    <= 1'b0;
    end else begin
      for (int c = 0; c < LANES; c++) begin
        if (i_cnt_clear) begin
          order_count_r[c] <= CNT32_W'(order_prev_r[c]) + CNT32_W'(order_inc[c]);
          port_count_r[c]  <= CNT32_W'(port_prev_r[c]) + CNT32_W'(port_inc[c]);
        end else begin
          if (order_inc[c]) begin
            order_count_r[c] <= order_count_r[c] + 1'b1;
          end
          if (port_inc[c]) begin
            port_count_r[c] <= port_count_r[c] + 1'b1;
          end
        end
      end
      order_prev_r <= order_err;
      port_prev_r  <= port_err;
      port_err_r   <= (|order_inc) || (|port_inc);
      err_prev_r   <= (|order_err) || (|port_err);
    end
  end

  // Selection 32 is the reference lane at every channel count, and a
  // selection between the last channel and 32 names no lane and reads zero.
  logic       sel_hit;
  logic [5:0] sel_lane;

  always_comb begin
    sel_hit  = 1'b0;
    sel_lane = '0;
    if (i_cnt_sel == SEL_REF) begin
      sel_hit  = 1'b1;
      sel_lane = 6'(REF);
    end else if (i_cnt_sel < SEL_CH_END) begin
      sel_hit  = 1'b1;
      sel_lane = i_cnt_sel;
    end
  end

  // selected counters, registered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_read_r <= '0;
      port_read_r  <= '0;
    end else if (!sel_hit) begin
      order_read_r <= '0;
      port_read_r  <= '0;
    end else if (i_cnt_clear) begin
      order_read_r <= CNT32_W'(order_prev_r[sel_lane[LANE_W-1:0]]);
      port_read_r  <= CNT32_W'(port_prev_r[sel_lane[LANE_W-1:0]]);
    end else begin
      order_read_r <= order_count_r[sel_lane];
      port_read_r  <= port_count_r[sel_lane];
    end
  end

  assign o_cnt_order = order_read_r;
  assign o_cnt_port  = port_read_r;
  // an error in the write cycle counts even on a saturated counter
  assign o_port_err  = port_err_r || (i_cnt_clear && err_prev_r);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // shots last far longer than the lane pipeline, which the entry queues
  // and the single set of shot registers rely on
  a_marker_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_shot_start |=> !i_shot_start ##1 !i_shot_start);

  a_shot_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_shot_start |-> ##2 o_shot_start);

  a_no_output_without_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|o_offer_valid) |-> $past(live_r));

  a_cnt_sel_none_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !sel_hit |=> (o_cnt_order == '0) && (o_cnt_port == '0));

  // a marker without a live shot loads settings that nothing reads
  a_ctx_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      marker_r && marker_shot_r.live |->
      (i_ctx[marker_shot_r.ctx] == ctx_r) && (i_chan_ctx[marker_shot_r.ctx] == chan_ctx_r));

  a_port_err_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_port_err |-> $past(
      (|order_err) || (|port_err)
  ));
`endif

endmodule

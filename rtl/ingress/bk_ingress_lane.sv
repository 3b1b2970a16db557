// ============================================================================
// bk_ingress_lane.sv : one TDC channel lane of the ingress
// ============================================================================

module bk_ingress_lane
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TDC port
    input logic    i_tdc_valid,
    input tstamp_t i_tdc_time,

    // shot of the event in the input register
    input logic                   i_live,
    input logic                   i_zoom,
    input logic                   i_parity,
    input logic                   i_bank,
    input logic                   i_marker,
    input chan_cfg_t              i_cfg,
    input logic      [       9:0] i_hist_start,
    input logic      [DEAD_W-1:0] i_dead,

    // to admission
    output logic   o_offer_valid,
    output offer_t o_offer,
    output logic   o_entry_valid,
    output entry_t o_entry,

    output logic [1:0] o_pending,
    output logic       o_order_err,
    output logic       o_port_err
);

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int OFF_W = 11;
  localparam int LIM_W = 15;
  localparam int SUM_W = 18;
  localparam int QUEUE_D = 2;

  localparam logic [1:0] QUEUE_FULL = 2'd2;

  localparam logic [LIM_W-1:0] PRE_SPAN_LSB = LIM_W'(PRE_BINS << CBIN_SHIFT);
  localparam logic [LIM_W-1:0] RANGE_BIN1_LSB = LIM_W'((PRE_BINS + 1) << CBIN_SHIFT);
  localparam hbin_t GATE_BIN0 = hbin_t'(PRE_BINS);

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic    in_valid_r;
  tstamp_t in_time_r;
  logic [1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_tdc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_time_r <= i_tdc_time;
  end

  // ==========================================================================
  // Shot settings, taken at the marker
  // ==========================================================================

  logic              enable_r;
  logic              gate_exists_r;
  logic  [OFF_W-1:0] offset_r;
  logic  [LIM_W-1:0] gate_lo_r;
  logic  [LIM_W-1:0] gate_hi_r;
  logic  [SUM_W-1:0] span_base_r;
  logic  [SUM_W-1:0] gate_base_r;
  hbin_t             gate_bin_r;

  logic  [OFF_W-1:0] offset_nxt;
  logic  [LIM_W-1:0] gate_lo_nxt;
  logic  [LIM_W-1:0] gate_hi_nxt;

  // Region bases are R - D + 1 in timestamp units, so that y = ts - base is
  // t_last + D - R - 1 and the slot o - 1 is simply y >> 4. Each limit is
  // written as one sum of the context fields, not chained through the
  // offset, so that it maps to one carry-save tree and one adder.
  logic  [SUM_W-1:0] span_base_nxt;
  logic  [SUM_W-1:0] gate_base_nxt;

  always_comb begin
    offset_nxt = OFF_W'(i_cfg.skew) + OFF_W'(i_hist_start);
    gate_lo_nxt   = LIM_W'(i_cfg.skew) + LIM_W'(i_hist_start) + PRE_SPAN_LSB
        + LIM_W'({i_cfg.gate_start, 4'd0});
    gate_hi_nxt   = LIM_W'(i_cfg.skew) + LIM_W'(i_hist_start) + RANGE_BIN1_LSB
        + LIM_W'({i_cfg.gate_end, 4'd0});
    span_base_nxt = SUM_W'(i_cfg.skew) + SUM_W'(i_hist_start) - SUM_W'(i_dead) + 1'b1;
    gate_base_nxt = SUM_W'(i_cfg.skew) + SUM_W'(i_hist_start) + SUM_W'(PRE_SPAN_LSB)
        + SUM_W'({i_cfg.gate_start, 4'd0}) - SUM_W'(i_dead) + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r      <= 1'b0;
      gate_exists_r <= 1'b0;
    end else if (i_marker) begin
      enable_r      <= i_cfg.enable;
      gate_exists_r <= (i_cfg.gate_start != '0) && (i_cfg.gate_end >= i_cfg.gate_start);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_marker) begin
      offset_r    <= offset_nxt;
      gate_lo_r   <= gate_lo_nxt;
      gate_hi_r   <= gate_hi_nxt;
      span_base_r <= span_base_nxt;
      gate_base_r <= gate_base_nxt;
      gate_bin_r  <= GATE_BIN0 + hbin_t'(i_cfg.gate_start);
    end
  end

  // ==========================================================================
  // Event checks and binning
  // ==========================================================================

  logic                    have_last_r;
  tstamp_t                 last_time_r;
  logic                    take;
  logic                    order_ok;
  logic                    accept;
  logic signed [     12:0] rel_bin;
  logic                    after_span;
  logic                    in_pre;
  logic                    in_span;
  logic                    after_gate;
  logic                    before_gate_end;
  logic                    offered;
  logic        [SUM_W-1:0] span_y;
  logic        [SUM_W-1:0] gate_y;

  assign take            = in_valid_r && i_live && enable_r;
  assign order_ok        = !have_last_r || (in_time_r > last_time_r);
  assign accept          = take && order_ok;

  assign rel_bin         = 13'((signed'({1'b0, in_time_r}) - signed'({6'd0, offset_r})) >>> 4);
  assign after_span      = !rel_bin[12];
  assign in_pre          = after_span && (rel_bin[11:6] == '0);
  assign in_span         = after_span && (rel_bin[11:8] < 4'd3);
  assign after_gate      = ({1'b0, in_time_r} >= 17'(gate_lo_r));
  assign before_gate_end = ({1'b0, in_time_r} < 17'(gate_hi_r));
  assign offered         = !i_zoom && in_span && (in_pre || (after_gate && before_gate_end));

  assign span_y          = SUM_W'(in_time_r) - span_base_r;
  assign gate_y          = SUM_W'(in_time_r) - gate_base_r;

  // ==========================================================================
  // Dead-time tracking and entry records
  // ==========================================================================

  logic         span_passed_r;
  logic         gate_passed_r;
  logic         span_due_r;
  logic         gate_due_r;
  logic   [4:0] span_slot_r;
  logic   [4:0] gate_slot_r;

  logic         span_due_event;
  logic         gate_due_event;
  logic         span_passed_final;
  logic         gate_passed_final;
  logic         span_due_final;
  logic         gate_due_final;
  logic   [4:0] span_slot_final;
  logic   [4:0] gate_slot_final;
  logic         span_pass_now;
  logic         gate_pass_now;
  logic         push_span;
  logic         push_gate;
  entry_t       span_entry;
  entry_t       gate_entry;

  // what a record would say if this event stays the last one before R
  assign span_due_event = !i_zoom && !offered && !after_span && !span_y[SUM_W-1];
  assign gate_due_event = !i_zoom && !offered && !after_gate && !gate_y[SUM_W-1] && gate_exists_r;

  assign span_pass_now = accept && !i_zoom && after_span && !span_passed_r;
  assign gate_pass_now = accept && !i_zoom && gate_exists_r && after_gate && !gate_passed_r;

  // state after this cycle's event, for the end of the shot
  assign span_passed_final = span_passed_r || (accept && after_span);
  assign gate_passed_final = gate_passed_r || (accept && after_gate);
  assign span_due_final = accept ? span_due_event : span_due_r;
  assign gate_due_final = accept ? gate_due_event : gate_due_r;
  assign span_slot_final = accept ? span_y[8:4] : span_slot_r;
  assign gate_slot_final = accept ? gate_y[8:4] : gate_slot_r;

  always_comb begin
    push_span = (span_pass_now && span_due_r) || (i_marker && !span_passed_final && span_due_final);
    push_gate = (gate_pass_now && gate_due_r) || (i_marker && !gate_passed_final && gate_due_final);

    span_entry = '0;
    span_entry.region = REGION_SPAN;
    span_entry.start = hbin_t'(0);
    span_entry.slot = span_pass_now ? span_slot_r : span_slot_final;
    span_entry.parity = i_parity;
    span_entry.bank = i_bank;

    gate_entry = '0;
    gate_entry.region = REGION_GATE;
    gate_entry.start = gate_bin_r;
    gate_entry.slot = gate_pass_now ? gate_slot_r : gate_slot_final;
    gate_entry.parity = i_parity;
    gate_entry.bank = i_bank;
  end

  // gap_r counts the cycles since the previous accepted event minus one,
  // saturating at 3, so an event seen with gap_r below 3 is too close
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= 2'd3;
    end else if (accept) begin
      gap_r <= 2'd0;
    end else if (gap_r != 2'd3) begin
      gap_r <= gap_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_last_r   <= 1'b0;
      span_passed_r <= 1'b0;
      gate_passed_r <= 1'b0;
      span_due_r    <= 1'b0;
      gate_due_r    <= 1'b0;
    end else if (i_marker) begin
      have_last_r   <= 1'b0;
      span_passed_r <= 1'b0;
      gate_passed_r <= 1'b0;
      span_due_r    <= 1'b0;
      gate_due_r    <= 1'b0;
    end else if (accept) begin
      have_last_r   <= 1'b1;
      span_passed_r <= span_passed_final;
      gate_passed_r <= gate_passed_final;
      span_due_r    <= span_due_event;
      gate_due_r    <= gate_due_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      last_time_r <= in_time_r;
      span_slot_r <= span_y[8:4];
      gate_slot_r <= gate_y[8:4];
    end
  end

  // ==========================================================================
  // Entry record queue
  // ==========================================================================

  // Each shot pushes at most two records, and the next shot cannot push
  // before its second event, so two entries are enough.
  entry_t [QUEUE_D-1:0] queue_r;
  logic   [        1:0] queue_count_r;
  entry_t [QUEUE_D-1:0] queue_nxt;
  logic   [        1:0] queue_count_nxt;
  logic                 queue_overflow;

  always_comb begin
    queue_nxt       = queue_r;
    queue_count_nxt = queue_count_r;
    queue_overflow  = 1'b0;

    // pop the head
    if (queue_count_r != 2'd0) begin
      queue_nxt[0]    = queue_r[1];
      queue_count_nxt = queue_count_r - 2'd1;
    end

    // span record ahead of the gate record
    if (push_span) begin
      if (queue_count_nxt == 2'd0) begin
        queue_nxt[0] = span_entry;
      end else begin
        queue_nxt[1] = span_entry;
      end
      queue_overflow  = (queue_count_nxt == QUEUE_FULL);
      queue_count_nxt = queue_count_nxt + 2'd1;
    end

    if (push_gate) begin
      if (queue_count_nxt == 2'd0) begin
        queue_nxt[0] = gate_entry;
      end else begin
        queue_nxt[1] = gate_entry;
      end
      queue_overflow  = queue_overflow || (queue_count_nxt == QUEUE_FULL);
      queue_count_nxt = queue_count_nxt + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= 2'd0;
    end else begin
      queue_count_r <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  assign o_entry_valid = (queue_count_r != 2'd0);
  assign o_entry       = queue_r[0];

  // ==========================================================================
  // Offer and error outputs
  // ==========================================================================

  logic   offer_valid_r;
  offer_t offer_r;
  logic   order_err_r;
  logic   port_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
      order_err_r   <= 1'b0;
      port_err_r    <= 1'b0;
    end else begin
      offer_valid_r <= accept && offered;
      order_err_r   <= take && !order_ok;
      port_err_r    <= accept && (gap_r != 2'd3);
    end
  end

  always_ff @(posedge i_clk) begin
    offer_r.bin    <= hbin_t'(rel_bin[9:0]);
    offer_r.parity <= i_parity;
    offer_r.bank   <= i_bank;
  end

  assign o_offer_valid = offer_valid_r;
  assign o_offer       = offer_r;
  assign o_order_err   = order_err_r;
  assign o_port_err    = port_err_r;

  // ==========================================================================
  // Items in flight per bank
  // ==========================================================================

  always_comb begin
    o_pending = ({2{in_valid_r && i_live}} & {i_bank, !i_bank})
        | ({2{offer_valid_r}} & {offer_r.bank, !offer_r.bank})
        | ({2{queue_count_r != 2'd0}} & {queue_r[0].bank, !queue_r[0].bank})
        | ({2{queue_count_r == QUEUE_FULL}} & {queue_r[1].bank, !queue_r[1].bank});
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_overflow);

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= QUEUE_FULL);

  a_offer_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_offer_valid |-> (o_offer.bin < hbin_t'(COARSE_BINS)));

  a_entry_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_valid |-> (o_entry.region inside {REGION_SPAN, REGION_GATE}));

  a_offer_in_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && offered) |-> i_live && enable_r && !i_zoom);
`endif

endmodule

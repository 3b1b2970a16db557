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
    input logic i_live,
    input logic i_zoom,
    input logic i_parity,
    input logic i_bank,

    // settings of the shot that the marker starts
    input logic                       i_marker,
    input logic                       i_marker_zoom,
    input ingress_chan_t              i_cfg,
    input zplan_t                     i_plan,
    input logic          [       9:0] i_hist_start,
    input logic          [DEAD_W-1:0] i_dead,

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

  localparam int REGIONS = ZOOM_WINDOWS;
  localparam int LIM_W = 15;
  localparam int SUM_W = 18;
  localparam int QUEUE_D = 4;
  localparam int QCNT_W = 3;

  localparam logic [QCNT_W-1:0] QUEUE_FULL = QCNT_W'(QUEUE_D);

  localparam logic [LIM_W-1:0] PRE_SPAN_LSB = LIM_W'(PRE_BINS << CBIN_SHIFT);
  localparam logic [LIM_W-1:0] RANGE_BIN1_LSB = LIM_W'((PRE_BINS + 1) << CBIN_SHIFT);
  localparam hbin_t GATE_BIN0 = hbin_t'(PRE_BINS);
  localparam hbin_t ZOOM_BIN0 = hbin_t'(EV_ZOOM_BASE);

  // coarse bin field of a distance in LSB
  localparam int CBIN_LO = CBIN_SHIFT;
  localparam int CBIN_HI = CBIN_SHIFT + HBIN_W - 1;
  localparam hbin_t SPAN_END = hbin_t'(COARSE_BINS);

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic          in_valid_r;
  tstamp_t       in_time_r;
  logic    [1:0] gap_r;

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

  // A coarse shot uses region 0 for the span and region 1 for the gate, a
  // zoom shot one region per window. Region starts are raw timestamps, and
  // region bases are start - D + 1, so that y = ts - base is t_last + D - R
  // - 1 and the slot o - 1 is y >> 4 (coarse) or y >> 1 (zoom). The
  // context fields come from registers, but the plan comes from the ports
  // in the marker cycle, so a window limit adds the plan start last, to a
  // sum of the context fields that the three windows share.
  logic                           enable_r;
  logic  [REGIONS-1:0]            region_valid_r;
  logic  [REGIONS-1:0][LIM_W-1:0] region_lo_r;
  logic  [REGIONS-1:0][SUM_W-1:0] region_base_r;
  logic  [  LIM_W-1:0]            gate_hi_r;
  hbin_t                          gate_bin_r;

  logic  [REGIONS-1:0]            region_valid_nxt;
  logic  [REGIONS-1:0][LIM_W-1:0] region_lo_nxt;
  logic  [REGIONS-1:0][SUM_W-1:0] region_base_nxt;
  logic  [  LIM_W-1:0]            gate_hi_nxt;
  logic  [  LIM_W-1:0]            window_lo;
  logic  [  SUM_W-1:0]            window_base;

  always_comb begin
    window_lo = LIM_W'(i_cfg.skew) + LIM_W'(i_hist_start) + PRE_SPAN_LSB;
    window_base = SUM_W'(i_cfg.skew) + SUM_W'(i_hist_start) + SUM_W'(PRE_SPAN_LSB)
        - SUM_W'(i_dead) + 1'b1;

    gate_hi_nxt = LIM_W'(i_cfg.skew) + LIM_W'(i_hist_start) + RANGE_BIN1_LSB
        + LIM_W'({i_cfg.gate_end, 4'd0});

    if (i_marker_zoom) begin
      for (int w = 0; w < REGIONS; w++) begin
        region_valid_nxt[w] = i_plan[w].valid;
        region_lo_nxt[w] = window_lo + LIM_W'({i_plan[w].start, 1'b0});
        region_base_nxt[w] = window_base + SUM_W'({i_plan[w].start, 1'b0});
      end
    end else begin
      region_valid_nxt[0] = 1'b1;
      region_lo_nxt[0] = LIM_W'(i_cfg.skew) + LIM_W'(i_hist_start);
      region_base_nxt[0] = SUM_W'(i_cfg.skew) + SUM_W'(i_hist_start) - SUM_W'(i_dead) + 1'b1;

      region_valid_nxt[1] = (i_cfg.gate_start != '0) && (i_cfg.gate_end >= i_cfg.gate_start);
      region_lo_nxt[1] = LIM_W'(i_cfg.skew) + LIM_W'(i_hist_start) + PRE_SPAN_LSB
          + LIM_W'({i_cfg.gate_start, 4'd0});
      region_base_nxt[1] = SUM_W'(i_cfg.skew) + SUM_W'(i_hist_start) + SUM_W'(PRE_SPAN_LSB)
          + SUM_W'({i_cfg.gate_start, 4'd0}) - SUM_W'(i_dead) + 1'b1;

      region_valid_nxt[2] = 1'b0;
      region_lo_nxt[2] = '0;
      region_base_nxt[2] = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r       <= 1'b0;
      region_valid_r <= '0;
    end else if (i_marker) begin
      enable_r       <= i_cfg.enable;
      region_valid_r <= region_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_marker) begin
      region_lo_r   <= region_lo_nxt;
      region_base_r <= region_base_nxt;
      gate_hi_r     <= gate_hi_nxt;
      gate_bin_r    <= GATE_BIN0 + hbin_t'(i_cfg.gate_start);
    end
  end

  // ==========================================================================
  // Event checks
  // ==========================================================================

  logic    have_last_r;
  tstamp_t last_time_r;
  logic    take;
  logic    order_ok;
  logic    accept;

  assign take     = in_valid_r && i_live && enable_r;
  assign order_ok = !have_last_r || (in_time_r > last_time_r);
  assign accept   = take && order_ok;

  // ==========================================================================
  // Region compares
  // ==========================================================================

  // Three subtractions per event, in parallel: the distance to each region
  // start gives the window test and the zoom bin, and the distance to each
  // base gives the entry slot.
  logic [REGIONS-1:0][SUM_W-1:0] start_dist;
  logic [REGIONS-1:0][SUM_W-1:0] base_dist;
  logic [REGIONS-1:0]            ahead;
  logic [REGIONS-1:0]            in_window;

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      start_dist[r] = SUM_W'(in_time_r) - SUM_W'(region_lo_r[r]);
      base_dist[r]  = SUM_W'(in_time_r) - region_base_r[r];
      ahead[r]      = start_dist[r][SUM_W-1];
      in_window[r]  = region_valid_r[r] && !ahead[r] && (start_dist[r][SUM_W-2:6] == '0);
    end
  end

  // ==========================================================================
  // Binning
  // ==========================================================================

  logic  in_pre;
  logic  in_span;
  logic  after_gate;
  logic  before_gate_end;
  logic  coarse_offered;
  logic  zoom_offered;
  logic  offered;
  hbin_t coarse_bin;
  hbin_t zoom_bin;

  // coarse shot, region 0 starts at bin 0
  assign in_pre = !ahead[0] && (start_dist[0][SUM_W-2:10] == '0);
  assign in_span         = !ahead[0] && (start_dist[0][SUM_W-2:CBIN_HI+1] == '0)
                           && (start_dist[0][CBIN_HI:CBIN_LO] < SPAN_END);
  assign after_gate = !ahead[1];
  assign before_gate_end = ({1'b0, in_time_r} < 17'(gate_hi_r));
  assign coarse_offered = in_span && (in_pre || (after_gate && before_gate_end));
  assign coarse_bin = start_dist[0][CBIN_HI:CBIN_LO];

  // zoom shot, windows never overlap
  always_comb begin
    zoom_offered = 1'b0;
    zoom_bin     = ZOOM_BIN0;
    for (int w = 0; w < REGIONS; w++) begin
      if (in_window[w]) begin
        zoom_offered = 1'b1;
        zoom_bin = ZOOM_BIN0 + hbin_t'(w * ZOOM_BINS) + hbin_t'(start_dist[w][5:1]);
      end
    end
  end

  assign offered = i_zoom ? zoom_offered : coarse_offered;

  // ==========================================================================
  // Dead-time tracking and entry records
  // ==========================================================================

  logic   [REGIONS-1:0]      passed_r;
  logic   [REGIONS-1:0]      due_r;
  logic   [REGIONS-1:0][4:0] slot_r;

  logic   [REGIONS-1:0]      due_event;
  logic   [REGIONS-1:0][4:0] slot_event;
  logic   [REGIONS-1:0]      pass_now;
  logic   [REGIONS-1:0]      passed_final;
  logic   [REGIONS-1:0]      due_final;
  logic   [REGIONS-1:0][4:0] slot_final;
  logic   [REGIONS-1:0]      push;
  entry_t [REGIONS-1:0]      region_entry;

  // A coarse record is due only after an event that was not offered,
  // because the dead-time term of the pile-up unit covers histogrammed
  // events. A zoom record is due after any event, since an event offered in
  // one window also leaves the detector dead in the next.
  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      due_event[r] = region_valid_r[r] && ahead[r] && !base_dist[r][SUM_W-1]
                     && (i_zoom || !offered);
      if (!i_zoom) begin
        slot_event[r] = base_dist[r][8:4];
      end else if (base_dist[r][SUM_W-2:6] != '0) begin
        slot_event[r] = 5'd31;
      end else begin
        slot_event[r] = base_dist[r][5:1];
      end

      pass_now[r]     = accept && region_valid_r[r] && !ahead[r] && !passed_r[r];
      passed_final[r] = passed_r[r] || (accept && !ahead[r]);
      due_final[r]    = accept ? due_event[r] : due_r[r];
      slot_final[r]   = accept ? slot_event[r] : slot_r[r];

      push[r]         = (pass_now[r] && due_r[r]) || (i_marker && !passed_final[r] && due_final[r]);
    end
  end

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      region_entry[r] = '0;
      if (i_zoom) begin
        region_entry[r].region = region_e'(3'(REGION_ZOOM0) + 3'(r));
        region_entry[r].start  = ZOOM_BIN0 + hbin_t'(r * ZOOM_BINS);
      end else if (r == 1) begin
        region_entry[r].region = REGION_GATE;
        region_entry[r].start  = gate_bin_r;
      end else begin
        region_entry[r].region = REGION_SPAN;
        region_entry[r].start  = hbin_t'(0);
      end
      region_entry[r].slot   = pass_now[r] ? slot_r[r] : slot_final[r];
      region_entry[r].parity = i_parity;
      region_entry[r].bank   = i_bank;
    end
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
      have_last_r <= 1'b0;
      passed_r    <= '0;
      due_r       <= '0;
    end else if (i_marker) begin
      have_last_r <= 1'b0;
      passed_r    <= '0;
      due_r       <= '0;
    end else if (accept) begin
      have_last_r <= 1'b1;
      passed_r    <= passed_final;
      due_r       <= due_event;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      last_time_r <= in_time_r;
      slot_r      <= slot_event;
    end
  end

  // ==========================================================================
  // Entry record queue
  // ==========================================================================

  // A shot pushes at most three records. The next shot cannot push before
  // its second event, one cycle after its first at the earliest, and by
  // then at most two of the ending shot's records are left, so four entries
  // hold both shots even when the port contract is broken.
  entry_t [QUEUE_D-1:0] queue_r;
  logic   [ QCNT_W-1:0] queue_count_r;
  entry_t [QUEUE_D-1:0] queue_nxt;
  logic   [ QCNT_W-1:0] queue_count_nxt;
  logic                 queue_overflow;

  always_comb begin
    queue_nxt       = queue_r;
    queue_count_nxt = queue_count_r;
    queue_overflow  = 1'b0;

    // pop the head
    if (queue_count_r != '0) begin
      for (int i = 0; i < QUEUE_D - 1; i++) begin
        queue_nxt[i] = queue_r[i+1];
      end
      queue_count_nxt = queue_count_r - 1'b1;
    end

    // records in region order
    for (int r = 0; r < REGIONS; r++) begin
      if (push[r]) begin
        for (int i = 0; i < QUEUE_D; i++) begin
          if (queue_count_nxt == QCNT_W'(i)) begin
            queue_nxt[i] = region_entry[r];
          end
        end
        queue_overflow  = queue_overflow || (queue_count_nxt == QUEUE_FULL);
        queue_count_nxt = queue_count_nxt + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_count_r <= '0;
    end else begin
      queue_count_r <= queue_count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
  end

  assign o_entry_valid = (queue_count_r != '0);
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
    offer_r.bin    <= i_zoom ? zoom_bin : coarse_bin;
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
        | ({2{offer_valid_r}} & {offer_r.bank, !offer_r.bank});
    for (int i = 0; i < QUEUE_D; i++) begin
      if (queue_count_r > QCNT_W'(i)) begin
        o_pending = o_pending | {queue_r[i].bank, !queue_r[i].bank};
      end
    end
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
      o_offer_valid |-> (o_offer.bin < hbin_t'(EV_BINS_PER_CH)));

  a_entry_region :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_entry_valid |-> (o_entry.region inside {REGION_SPAN, REGION_GATE, REGION_ZOOM0,
                                               REGION_ZOOM1, REGION_ZOOM2}));

  a_offer_in_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && offered) |-> i_live && enable_r);

  a_one_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_zoom |-> $onehot0(in_window));

  a_zoom_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && i_zoom && offered) |-> $onehot(
      in_window
  ));

  a_coarse_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (accept && !i_zoom && offered) |-> (coarse_bin < hbin_t'(COARSE_BINS)));
`endif

endmodule

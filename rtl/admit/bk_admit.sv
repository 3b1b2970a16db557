// ============================================================================
// bk_admit.sv : admission arbiter for one histogram engine
// ============================================================================

module bk_admit
  import bk_pkg::*;
  import bk_admit_pkg::*;
#(
    parameter int ENG_CH  = 16,
    parameter int CH_BASE = 0
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input admit_ctx_t [NUM_CTX-1:0] i_ctx,

    // from ingress
    input logic                i_shot_start,
    input shot_t               i_shot,
    input logic   [ENG_CH-1:0] i_offer_valid,
    input offer_t [ENG_CH-1:0] i_offer,
    input logic   [ENG_CH-1:0] i_entry_valid,
    input entry_t [ENG_CH-1:0] i_entry,

    // event updates, one per cycle
    output logic  o_upd_valid,
    output hupd_t o_upd,

    // truncation and entry updates, one per cycle
    output logic  o_tr_valid,
    output hupd_t o_tr,

    // items still queued, per bank
    output logic [1:0] o_pending,

    // per-channel counters, zero when i_cnt_sel is not one of ours
    input  logic [        5:0] i_cnt_sel,
    input  logic               i_cnt_clear,
    output logic [CNT32_W-1:0] o_cnt_offered,
    output logic [CNT32_W-1:0] o_cnt_accepted,
    output logic [CNT32_W-1:0] o_cnt_trunc,
    output logic [CNT32_W-1:0] o_cnt_notkept
);

  localparam int CH_IDX_W = ENG_CH_W;
  localparam logic [5:0] SEL_BASE = 6'(CH_BASE);
  localparam logic [5:0] SEL_SPAN = 6'(ENG_CH);
  localparam logic [POOL_W-1:0] POOL_CH = POOL_W'(ENG_CH);
  localparam int CH_PAD = 2 ** ENG_CH_W;
  localparam int LANE_W = $clog2(ENG_CH);
  localparam logic [CH_IDX_W-1:0] LAST_CH = CH_IDX_W'(ENG_CH - 1);

  // ==========================================================================
  // Signals
  // ==========================================================================

  // input stage
  logic                                     marker_r;
  logic                                     shot_live_r;
  logic                                     shot_parity_r;
  logic                                     shot_bank_r;
  logic        [      G_W-1:0]              shot_g_r;
  logic        [QUANTUM_W-1:0]              shot_quantum_r;
  logic        [   ENG_CH-1:0]              offer_valid_r;
  offer_t      [   ENG_CH-1:0]              offer_r;
  logic        [   ENG_CH-1:0]              entry_valid_r;
  entry_t      [   ENG_CH-1:0]              entry_r;
  logic        [      G_W-1:0]              ctx_g;
  logic        [QUANTUM_W-1:0]              ctx_quantum;

  // shot slots
  slot_state_e [          1:0]              slot_state_r;
  slot_state_e [          1:0]              slot_state_nxt;
  logic        [          1:0][    G_W-1:0] slot_g_r;
  logic        [          1:0]              slot_bank_r;
  logic        [          1:0][ POOL_W-1:0] pool_used_r;
  logic        [          1:0][ POOL_W-1:0] pool_used_nxt;
  logic        [          1:0][ POOL_W-1:0] pool_limit_r;
  logic        [          1:0][ POOL_W-1:0] pool_limit_nxt;
  logic        [          1:0]              pool_avail_r;
  logic        [          1:0][ WAIT_W-1:0] wait_r;
  logic                                     cur_parity_r;
  logic                                     cur_live_r;
  logic        [QUANTUM_W-1:0]              quantum_r;
  logic        [          1:0]              final_ok;
  logic        [          1:0]              retire;
  logic        [          1:0]              start;

  // lanes
  logic        [   CH_PAD-1:0]              g_req;
  logic        [   CH_PAD-1:0]              pool_req;
  qent_t       [   CH_PAD-1:0]              head;
  logic        [   CH_PAD-1:0]              grant;
  logic        [   CH_PAD-1:0]              tr_req;
  tr_item_t    [   CH_PAD-1:0]              tr_item;
  logic        [   CH_PAD-1:0]              tr_grant;
  logic        [   ENG_CH-1:0][        1:0] lane_pending;
  logic        [   ENG_CH-1:0][CNT32_W-1:0] cnt_offered;
  logic        [   ENG_CH-1:0][CNT32_W-1:0] cnt_accepted;
  logic        [   ENG_CH-1:0][CNT32_W-1:0] cnt_trunc;
  logic        [   ENG_CH-1:0][CNT32_W-1:0] cnt_notkept;
  logic        [   ENG_CH-1:0]              prev_offered;
  logic        [   ENG_CH-1:0]              prev_accepted;
  logic        [   ENG_CH-1:0]              prev_trunc;
  logic        [   ENG_CH-1:0][ QCNT_W-1:0] prev_notkept;

  // arbitration
  logic        [ CH_IDX_W-1:0]              g_last_r;
  logic        [ CH_IDX_W-1:0]              g_pick;
  logic                                     g_any;
  logic        [ CH_IDX_W-1:0]              drr_ptr_r;
  logic        [QUANTUM_W-1:0]              drr_deficit_r;
  logic        [ CH_IDX_W-1:0]              drr_next;
  logic                                     drr_any;
  logic                                     drr_hold;
  logic                                     serve;
  logic                                     serve_pool;
  logic        [ CH_IDX_W-1:0]              serve_ch;
  qent_t                                    serve_head;
  logic                                     serve_slot;
  logic        [ CH_IDX_W-1:0]              tr_last_r;
  logic        [ CH_IDX_W-1:0]              tr_pick;
  logic                                     tr_any;

  // outputs
  logic                                     upd_valid_r;
  hupd_t                                    upd_r;
  logic                                     tr_valid_r;
  hupd_t                                    tr_r;
  logic        [          1:0]              pending;
  logic        [          5:0]              cnt_local;
  logic                                     cnt_below;
  logic                                     cnt_ours;
  logic        [   LANE_W-1:0]              cnt_lane;

  // ==========================================================================
  // Input stage
  // ==========================================================================

  logic                                     unused_fields;
  assign unused_fields = ^{i_shot.zoom, i_shot.first, serve_head.guaranteed};

  // G above the register range would overdraw the pool, so it is held at
  // G_MAX here as well as being asserted below.
  always_comb begin
    ctx_g       = i_ctx[i_shot.ctx].g;
    ctx_quantum = i_ctx[i_shot.ctx].quantum;
    if (ctx_g > G_LIMIT) begin
      ctx_g = G_LIMIT;
    end
    if (ctx_quantum == '0) begin
      ctx_quantum = QUANTUM_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      marker_r      <= 1'b0;
      offer_valid_r <= '0;
      entry_valid_r <= '0;
    end else begin
      marker_r      <= i_shot_start;
      offer_valid_r <= i_offer_valid;
      entry_valid_r <= i_entry_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    shot_live_r    <= i_shot.live;
    shot_parity_r  <= i_shot.parity;
    shot_bank_r    <= i_shot.bank;
    shot_g_r       <= ctx_g;
    shot_quantum_r <= ctx_quantum;
    offer_r        <= i_offer;
    entry_r        <= i_entry;
  end

  // ==========================================================================
  // Shot slots
  // ==========================================================================

  // The slot index is the shot parity. A live marker starts its shot in the
  // slot of its parity and retires the shot that slot held, two shots back.
  // Retiring a free slot has no effect.
  always_comb begin
    retire = '0;
    start  = '0;
    if (marker_r) begin
      if (shot_live_r) begin
        retire[shot_parity_r] = 1'b1;
        start[shot_parity_r]  = 1'b1;
      end else if (cur_live_r) begin
        retire[!cur_parity_r] = 1'b1;
      end
    end
  end

  always_comb begin
    slot_state_nxt = slot_state_r;
    pool_limit_nxt = pool_limit_r;
    pool_used_nxt  = pool_used_r;
    if (serve_pool) begin
      pool_used_nxt[serve_slot] = pool_used_r[serve_slot] + 1'b1;
    end
    for (int s = 0; s < 2; s++) begin
      if (retire[s]) begin
        slot_state_nxt[s] = SLOT_FREE;
      end
    end
    if (marker_r && cur_live_r) begin
      slot_state_nxt[cur_parity_r] = SLOT_ENDING;
    end
    if (marker_r && shot_live_r) begin
      slot_state_nxt[shot_parity_r] = SLOT_CURRENT;
      pool_limit_nxt[shot_parity_r] = POOL_SLOTS - POOL_CH * POOL_W'(shot_g_r);
      pool_used_nxt[shot_parity_r]  = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_state_r <= {SLOT_FREE, SLOT_FREE};
      slot_g_r     <= '0;
      slot_bank_r  <= '0;
      pool_used_r  <= '0;
      pool_limit_r <= '0;
      pool_avail_r <= '0;
      wait_r       <= '0;
      cur_parity_r <= 1'b0;
      cur_live_r   <= 1'b0;
      quantum_r    <= QUANTUM_W'(1);
    end else begin
      slot_state_r <= slot_state_nxt;
      pool_used_r  <= pool_used_nxt;
      pool_limit_r <= pool_limit_nxt;
      for (int s = 0; s < 2; s++) begin
        pool_avail_r[s] <= (pool_used_nxt[s] < pool_limit_nxt[s]);
        if (slot_state_nxt[s] != SLOT_ENDING) begin
          wait_r[s] <= '0;
        end else if (wait_r[s] != WAIT_DONE) begin
          wait_r[s] <= wait_r[s] + 1'b1;
        end
      end
      if (marker_r) begin
        cur_live_r <= shot_live_r;
        if (shot_live_r) begin
          cur_parity_r               <= shot_parity_r;
          quantum_r                  <= shot_quantum_r;
          slot_g_r[shot_parity_r]    <= shot_g_r;
          slot_bank_r[shot_parity_r] <= shot_bank_r;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      final_ok[s] = (slot_state_r[s] == SLOT_ENDING) && (wait_r[s] == WAIT_DONE);
    end
  end

  // ==========================================================================
  // Lanes
  // ==========================================================================

  for (genvar c = 0; c < ENG_CH; c++) begin : g_lane
    bk_admit_lane u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_cur_live     (cur_live_r),
        .i_cur_parity   (cur_parity_r),
        .i_slot_g       (slot_g_r),
        .i_slot_bank    (slot_bank_r),
        .i_pool_avail   (pool_avail_r),
        .i_final_ok     (final_ok),
        .i_retire       (retire),
        .i_start        (start),
        .i_offer_valid  (offer_valid_r[c]),
        .i_offer        (offer_r[c]),
        .i_entry_valid  (entry_valid_r[c]),
        .i_entry        (entry_r[c]),
        .o_g_req        (g_req[c]),
        .o_pool_req     (pool_req[c]),
        .o_head         (head[c]),
        .i_grant        (grant[c]),
        .o_tr_req       (tr_req[c]),
        .o_tr_item      (tr_item[c]),
        .i_tr_grant     (tr_grant[c]),
        .o_pending      (lane_pending[c]),
        .i_cnt_clear    (i_cnt_clear),
        .o_cnt_offered  (cnt_offered[c]),
        .o_cnt_accepted (cnt_accepted[c]),
        .o_cnt_trunc    (cnt_trunc[c]),
        .o_cnt_notkept  (cnt_notkept[c]),
        .o_prev_offered (prev_offered[c]),
        .o_prev_accepted(prev_accepted[c]),
        .o_prev_trunc   (prev_trunc[c]),
        .o_prev_notkept (prev_notkept[c])
    );
  end

  // channel indices are a full ENG_CH_W bits wide, unused ones never request
  if (ENG_CH < CH_PAD) begin : g_pad
    assign g_req[CH_PAD-1:ENG_CH]    = '0;
    assign pool_req[CH_PAD-1:ENG_CH] = '0;
    assign head[CH_PAD-1:ENG_CH]     = '0;
    assign tr_req[CH_PAD-1:ENG_CH]   = '0;
    assign tr_item[CH_PAD-1:ENG_CH]  = '0;
    logic unused_grant;
    assign unused_grant = ^{grant[CH_PAD-1:ENG_CH], tr_grant[CH_PAD-1:ENG_CH]};
  end

  // ==========================================================================
  // Service pick
  // ==========================================================================

  bk_admit_pick #(
      .N    (CH_PAD),
      .IDX_W(CH_IDX_W)
  ) u_pick_g (
      .i_req  (g_req),
      .i_last (g_last_r),
      .o_valid(g_any),
      .o_idx  (g_pick)
  );

  bk_admit_pick #(
      .N    (CH_PAD),
      .IDX_W(CH_IDX_W)
  ) u_pick_drr (
      .i_req  (pool_req),
      .i_last (drr_ptr_r),
      .o_valid(drr_any),
      .o_idx  (drr_next)
  );

  // The turn holder keeps serving while its deficit lasts. Otherwise the turn
  // passes to the next eligible channel, which is served at once.
  always_comb begin
    drr_hold   = pool_req[drr_ptr_r] && (drr_deficit_r != '0);
    serve      = g_any || drr_any;
    serve_pool = !g_any && drr_any;
    if (g_any) begin
      serve_ch = g_pick;
    end else if (drr_hold) begin
      serve_ch = drr_ptr_r;
    end else begin
      serve_ch = drr_next;
    end
    serve_head = head[serve_ch];
    serve_slot = serve_head.slot;
    grant      = '0;
    if (serve) begin
      grant[serve_ch] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_last_r      <= LAST_CH;
      drr_ptr_r     <= LAST_CH;
      drr_deficit_r <= '0;
    end else begin
      if (g_any) begin
        g_last_r <= g_pick;
      end
      if (serve_pool) begin
        if (drr_hold) begin
          drr_deficit_r <= drr_deficit_r - 1'b1;
        end else begin
          drr_ptr_r     <= drr_next;
          drr_deficit_r <= quantum_r - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Truncation and entry queue
  // ==========================================================================

  bk_admit_pick #(
      .N    (CH_PAD),
      .IDX_W(CH_IDX_W)
  ) u_pick_tr (
      .i_req  (tr_req),
      .i_last (tr_last_r),
      .o_valid(tr_any),
      .o_idx  (tr_pick)
  );

  always_comb begin
    tr_grant = '0;
    if (tr_any) begin
      tr_grant[tr_pick] = 1'b1;
    end
  end

  // ==========================================================================
  // Output registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      tr_valid_r  <= 1'b0;
      tr_last_r   <= LAST_CH;
    end else begin
      upd_valid_r <= serve;
      tr_valid_r  <= tr_any;
      if (tr_any) begin
        tr_last_r <= tr_pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    upd_r.bank <= serve_head.bank;
    upd_r.ch   <= serve_ch;
    upd_r.bin  <= serve_head.bin;
    tr_r.bank  <= tr_item[tr_pick].bank;
    tr_r.ch    <= tr_pick;
    tr_r.bin   <= tr_item[tr_pick].bin;
  end

  assign o_upd_valid = upd_valid_r;
  assign o_upd       = upd_r;
  assign o_tr_valid  = tr_valid_r;
  assign o_tr        = tr_r;

  // ==========================================================================
  // Pending per bank
  // ==========================================================================

  always_comb begin
    pending = '0;
    for (int c = 0; c < ENG_CH; c++) begin
      pending = pending | lane_pending[c];
      if (offer_valid_r[c]) begin
        pending[offer_r[c].bank] = 1'b1;
      end
      if (entry_valid_r[c]) begin
        pending[entry_r[c].bank] = 1'b1;
      end
    end
    if (upd_valid_r) begin
      pending[upd_r.bank] = 1'b1;
    end
    if (tr_valid_r) begin
      pending[tr_r.bank] = 1'b1;
    end
  end

  assign o_pending = pending;

  // ==========================================================================
  // Counter read
  // ==========================================================================

  // the borrow of the subtraction marks a channel below ours
  assign {cnt_below, cnt_local} = {1'b0, i_cnt_sel} - {1'b0, SEL_BASE};
  assign cnt_ours = !cnt_below && (cnt_local < SEL_SPAN);
  assign cnt_lane = cnt_local[LANE_W-1:0];

  // the clear pulse shows the increments of the write cycle, as the lanes
  // restart from them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_cnt_offered  <= '0;
      o_cnt_accepted <= '0;
      o_cnt_trunc    <= '0;
      o_cnt_notkept  <= '0;
    end else if (!cnt_ours) begin
      o_cnt_offered  <= '0;
      o_cnt_accepted <= '0;
      o_cnt_trunc    <= '0;
      o_cnt_notkept  <= '0;
    end else if (i_cnt_clear) begin
      o_cnt_offered  <= CNT32_W'(prev_offered[cnt_lane]);
      o_cnt_accepted <= CNT32_W'(prev_accepted[cnt_lane]);
      o_cnt_trunc    <= CNT32_W'(prev_trunc[cnt_lane]);
      o_cnt_notkept  <= CNT32_W'(prev_notkept[cnt_lane]);
    end else begin
      o_cnt_offered  <= cnt_offered[cnt_local[CH_IDX_W-1:0]];
      o_cnt_accepted <= cnt_accepted[cnt_local[CH_IDX_W-1:0]];
      o_cnt_trunc    <= cnt_trunc[cnt_local[CH_IDX_W-1:0]];
      o_cnt_notkept  <= cnt_notkept[cnt_local[CH_IDX_W-1:0]];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef FORMAL
  // consecutive live markers alternate in parity
  always_comb begin
    if (i_rst_n && marker_r && shot_live_r && cur_live_r) begin
      assume (shot_parity_r != cur_parity_r);
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assert (slot_g_r[0] <= G_LIMIT && slot_g_r[1] <= G_LIMIT);
    end
  end
`endif

  // verilog_format: off
`ifndef SYNTHESIS
  property p_g_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_shot_start && i_shot.live) |-> i_ctx[i_shot.ctx].g <= G_LIMIT;
  endproperty
  a_g_range :
  assert property (p_g_range);

  property p_quantum_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_shot_start && i_shot.live) |-> i_ctx[i_shot.ctx].quantum != '0;
  endproperty
  a_quantum_range :
  assert property (p_quantum_range);

  property p_parity_alternates;
    @(posedge i_clk) disable iff (!i_rst_n)
      (marker_r && shot_live_r && cur_live_r) |-> shot_parity_r != cur_parity_r;
  endproperty
  a_parity_alternates :
  assert property (p_parity_alternates);

  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant
    ) && $onehot0(
        tr_grant
    );
  endproperty
  a_grant_onehot :
  assert property (p_grant_onehot);

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n)
      serve |-> (g_req[serve_ch] || (!g_any && pool_req[serve_ch]));
  endproperty
  a_grant_requested :
  assert property (p_grant_requested);

  property p_pool_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      pool_used_r[0] <= pool_limit_r[0] && pool_used_r[1] <= pool_limit_r[1];
  endproperty
  a_pool_bound :
  assert property (p_pool_bound);

  property p_pool_draw;
    @(posedge i_clk) disable iff (!i_rst_n)
      serve_pool |-> pool_avail_r[serve_slot] && !serve_head.guaranteed;
  endproperty
  a_pool_draw :
  assert property (p_pool_draw);

  property p_upd_known;
    @(posedge i_clk) disable iff (!i_rst_n) o_upd_valid |-> !$isunknown(o_upd);
  endproperty
  a_upd_known :
  assert property (p_upd_known);

  // Guaranteed service bound. A guaranteed head is granted within ENG_CH
  // cycles, and a guaranteed entry within 2 G_MAX ENG_CH cycles of its queue
  // write, because at most 2 G_MAX - 1 guaranteed entries are ahead of it.
  localparam int HEAD_WAIT_W = $clog2(ENG_CH + 1);
  localparam logic [HEAD_WAIT_W-1:0] HEAD_LAST = HEAD_WAIT_W'(ENG_CH - 1);
  localparam logic [31:0] ENTRY_BOUND = 2 * G_MAX * ENG_CH;

  logic [ENG_CH-1:0][HEAD_WAIT_W-1:0] g_wait_r;
  logic [      31:0]                  cycle_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_wait_r <= '0;
      cycle_r  <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
      for (int c = 0; c < ENG_CH; c++) begin
        g_wait_r[c] <= (g_req[c] && !grant[c]) ? g_wait_r[c] + 1'b1 : '0;
      end
    end
  end

  for (genvar c = 0; c < ENG_CH; c++) begin : g_service
    logic [FIFO_DEPTH-1:0][31:0] stamp_r;
    logic [    QPTR_W-1:0]       stamp_wr_r;
    logic [    QPTR_W-1:0]       stamp_rd_r;
    logic                        g_push;
    logic                        g_pop;

    assign g_push = g_lane[c].u_lane.fifo_push && g_lane[c].u_lane.fifo_entry.guaranteed;
    assign g_pop  = grant[c] && head[c].guaranteed;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stamp_wr_r <= '0;
        stamp_rd_r <= '0;
      end else begin
        if (g_push) begin
          stamp_wr_r <= stamp_wr_r + 1'b1;
        end
        if (g_pop) begin
          stamp_rd_r <= stamp_rd_r + 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (g_push) begin
        stamp_r[stamp_wr_r] <= cycle_r;
      end
    end

    property p_g_head_served;
      @(posedge i_clk) disable iff (!i_rst_n)
        (g_req[c] && (g_wait_r[c] == HEAD_LAST)) |-> grant[c];
    endproperty
    a_g_head_served :
    assert property (p_g_head_served);

    property p_g_entry_served;
      @(posedge i_clk) disable iff (!i_rst_n)
        g_pop |-> (cycle_r - stamp_r[stamp_rd_r]) <= ENTRY_BOUND;
    endproperty
    a_g_entry_served :
    assert property (p_g_entry_served);
  end
`endif
// verilog_format: on

endmodule

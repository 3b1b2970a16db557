// ============================================================================
// bk_admit_lane.sv : one channel of admission, queue and shot state
// ============================================================================

module bk_admit_lane
  import bk_pkg::*;
  import bk_admit_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // shot slots from the engine control
    input logic                i_cur_live,
    input logic                i_cur_parity,
    input logic [1:0][G_W-1:0] i_slot_g,
    input logic [1:0]          i_slot_bank,
    input logic [1:0]          i_pool_avail,
    input logic [1:0]          i_final_ok,
    input logic [1:0]          i_retire,
    input logic [1:0]          i_start,

    // arrivals
    input logic   i_offer_valid,
    input offer_t i_offer,
    input logic   i_entry_valid,
    input entry_t i_entry,

    // head and service
    output logic  o_g_req,
    output logic  o_pool_req,
    output qent_t o_head,
    input  logic  i_grant,

    // truncation and entry items
    output logic     o_tr_req,
    output tr_item_t o_tr_item,
    input  logic     i_tr_grant,

    output logic [1:0] o_pending,

    // counters
    input  logic               i_cnt_clear,
    output logic [CNT32_W-1:0] o_cnt_offered,
    output logic [CNT32_W-1:0] o_cnt_accepted,
    output logic [CNT32_W-1:0] o_cnt_trunc,
    output logic [CNT32_W-1:0] o_cnt_notkept,
    output logic               o_prev_offered,
    output logic               o_prev_accepted,
    output logic               o_prev_trunc,
    output logic [ QCNT_W-1:0] o_prev_notkept
);

  localparam int OFFERED_W = G_W;

  // ==========================================================================
  // Per-slot shot state
  // ==========================================================================

  logic     [         1:0][OFFERED_W-1:0]             offered_r;
  logic     [         1:0][OFFERED_W-1:0]             offered_upd;
  logic     [         1:0][   KEPT_W-1:0]             kept_r;
  logic     [         1:0][   KEPT_W-1:0]             kept_upd;
  logic     [         1:0]                            ended_r;
  logic     [         1:0]                            ended_upd;
  logic     [         1:0][   HBIN_W-1:0]             trunc_bin_r;
  logic     [         1:0][   HBIN_W-1:0]             trunc_bin_upd;
  logic     [         1:0]                            trunc_bank_r;
  logic     [         1:0]                            trunc_bank_upd;
  logic     [         1:0][ENTRY_MAX-1:0]             entry_valid_r;
  logic     [         1:0][ENTRY_MAX-1:0]             entry_valid_upd;
  logic     [         1:0][ENTRY_MAX-1:0][HBIN_W-1:0] entry_start_r;
  logic     [         1:0][ENTRY_MAX-1:0][HBIN_W-1:0] entry_start_upd;
  logic     [         1:0][ENTRY_MAX-1:0][HBIN_W-1:0] entry_tbin_r;
  logic     [         1:0][ENTRY_MAX-1:0][HBIN_W-1:0] entry_tbin_upd;
  logic     [         1:0][ENTRY_MAX-1:0]             entry_bank_r;
  logic     [         1:0][ENTRY_MAX-1:0]             entry_bank_upd;
  logic     [         1:0]                            fin_done_r;
  logic     [         1:0]                            fin_done_upd;

  // finalized items waiting for the update queue
  logic     [ITEM_MAX-1:0]                            item_valid_r;
  logic     [ITEM_MAX-1:0]                            item_valid_nxt;
  tr_item_t [ITEM_MAX-1:0]                            item_r;
  tr_item_t [ITEM_MAX-1:0]                            item_nxt;

  // queue
  logic                                               fifo_push;
  qent_t                                              fifo_entry;
  logic                                               fifo_flush;
  logic                                               fifo_tail;
  logic                                               head_valid;
  qent_t                                              head;
  logic     [  QCNT_W-1:0]                            count;
  logic     [         1:0][   QCNT_W-1:0]             queued;
  logic     [         1:0][   QCNT_W-1:0]             queued_g;
  logic     [  QCNT_W-1:0]                            removed;
  hbin_t                                              removed_bin;
  logic                                               removed_bank;

  // arrival
  logic     [         1:0]                            slot_current;
  logic                                               arrive_slot;
  logic                                               arrive_open;
  logic                                               arrive_ended;
  logic                                               arrive_g;
  logic                                               arrive_full;
  logic                                               arrive_push;
  logic                                               arrive_space;
  logic                                               arrive_discard;
  logic                                               head_drop;
  logic                                               head_capped;
  logic                                               retire_hit;

  // finalization
  logic     [         1:0]                            finalize;
  logic                                               fin_slot;

  // counters
  logic                                               inc_offered_r;
  logic                                               inc_accepted_r;
  logic                                               inc_trunc_r;
  logic     [  QCNT_W-1:0]                            inc_notkept_r;
  logic     [  QCNT_W-1:0]                            inc_notkept;
  logic                                               prev_offered_r;
  logic                                               prev_accepted_r;
  logic                                               prev_trunc_r;
  logic     [  QCNT_W-1:0]                            prev_notkept_r;
  logic     [ CNT32_W-1:0]                            cnt_offered_r;
  logic     [ CNT32_W-1:0]                            cnt_accepted_r;
  logic     [ CNT32_W-1:0]                            cnt_trunc_r;
  logic     [ CNT32_W-1:0]                            cnt_notkept_r;

  // ==========================================================================
  // Queue
  // ==========================================================================

  bk_admit_fifo u_fifo (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (fifo_push),
      .i_push_entry  (fifo_entry),
      .i_pop         (i_grant),
      .i_flush       (fifo_flush),
      .i_tail        (fifo_tail),
      .o_head_valid  (head_valid),
      .o_head        (head),
      .o_count       (count),
      .o_queued      (queued),
      .o_queued_g    (queued_g),
      .o_removed     (removed),
      .o_removed_bin (removed_bin),
      .o_removed_bank(removed_bank)
  );

  // ==========================================================================
  // Head service and budget drop
  // ==========================================================================

  assign head_capped = (kept_r[head.slot] >= CAP_K);
  assign head_drop = head_valid && !head.guaranteed && (!i_pool_avail[head.slot] || head_capped);
  assign retire_hit = head_valid && i_retire[head.slot];

  assign o_g_req = head_valid && head.guaranteed;
  assign o_pool_req = head_valid && !head.guaranteed && !head_drop;
  assign o_head = head;

  assign fifo_flush = head_drop || retire_hit;

  // ==========================================================================
  // Arrival
  // ==========================================================================

  assign slot_current[0] = i_cur_live && !i_cur_parity;
  assign slot_current[1] = i_cur_live && i_cur_parity;

  // An arrival of the current shot first removes the ending shot's
  // non-guaranteed tail, so the space check sees the queue after it.
  always_comb begin
    arrive_slot = i_offer.parity;
    arrive_open = slot_current[arrive_slot];
    arrive_ended = ended_r[arrive_slot] || (fifo_flush && head_valid && (head.slot == arrive_slot));
    arrive_g = (offered_r[arrive_slot] < i_slot_g[arrive_slot]);
    fifo_tail    = i_offer_valid && arrive_open && !arrive_ended
                   && (queued[!arrive_slot] != queued_g[!arrive_slot]);
    arrive_full = (count >= DEPTH_Q) && !fifo_tail;

    arrive_push = i_offer_valid && arrive_open && !arrive_ended && !arrive_full;
    arrive_space = i_offer_valid && arrive_open && !arrive_ended && arrive_full;
    arrive_discard = i_offer_valid && !(arrive_open && !arrive_ended);

    fifo_push = arrive_push;
    fifo_entry.bin = i_offer.bin;
    fifo_entry.bank = i_offer.bank;
    fifo_entry.slot = arrive_slot;
    fifo_entry.guaranteed = arrive_g;
  end

  // ==========================================================================
  // Slot state update
  // ==========================================================================

  always_comb begin
    offered_upd     = offered_r;
    kept_upd        = kept_r;
    ended_upd       = ended_r;
    trunc_bin_upd   = trunc_bin_r;
    trunc_bank_upd  = trunc_bank_r;
    entry_valid_upd = entry_valid_r;
    entry_start_upd = entry_start_r;
    entry_tbin_upd  = entry_tbin_r;
    entry_bank_upd  = entry_bank_r;

    // offered count, saturating
    if (i_offer_valid && arrive_open && (offered_r[arrive_slot] != '1)) begin
      offered_upd[arrive_slot] = offered_r[arrive_slot] + 1'b1;
    end

    // service
    if (i_grant) begin
      kept_upd[head.slot] = kept_r[head.slot] + 1'b1;
    end

    // The first removed entry is earlier than any event already refused at
    // arrival, so it replaces that truncation bin.
    if (removed != '0) begin
      ended_upd[head.slot]      = 1'b1;
      trunc_bin_upd[head.slot]  = removed_bin;
      trunc_bank_upd[head.slot] = removed_bank;
    end else if (arrive_space) begin
      ended_upd[arrive_slot]      = 1'b1;
      trunc_bin_upd[arrive_slot]  = i_offer.bin;
      trunc_bank_upd[arrive_slot] = i_offer.bank;
    end

    // entry records, kept until finalization
    if (i_entry_valid) begin
      for (int e = ENTRY_MAX - 1; e >= 0; e--) begin
        if (!entry_valid_r[i_entry.parity][e]
            && ((e == 0) || entry_valid_r[i_entry.parity][(e > 0) ? e - 1 : 0])) begin
          entry_valid_upd[i_entry.parity][e] = 1'b1;
          entry_start_upd[i_entry.parity][e] = i_entry.start;
          entry_bank_upd[i_entry.parity][e]  = i_entry.bank;
          entry_tbin_upd[i_entry.parity][e]  = entry_bin(i_entry.region, i_entry.slot);
        end
      end
    end
  end

  function automatic hbin_t entry_bin(input region_e region, input logic [4:0] slot);
    case (region)
      REGION_SPAN:  entry_bin = SPAN_BIN + HBIN_W'(slot);
      REGION_GATE:  entry_bin = GATE_BIN + HBIN_W'(slot);
      REGION_ZOOM0: entry_bin = ZOOM0_BIN + HBIN_W'(slot);
      REGION_ZOOM1: entry_bin = ZOOM1_BIN + HBIN_W'(slot);
      REGION_ZOOM2: entry_bin = ZOOM2_BIN + HBIN_W'(slot);
      default:      entry_bin = ZOOM2_BIN + HBIN_W'(slot);
    endcase
  endfunction

  // ==========================================================================
  // Finalization
  // ==========================================================================

  // A retired slot is finalized at once, whatever is still waiting, because
  // its state is reused by the shot that starts in the same cycle.
  always_comb begin
    for (int s = 0; s < 2; s++) begin
      finalize[s] = !fin_done_r[s]
                    && (i_retire[s]
                        || (i_final_ok[s] && (queued[s] == '0) && (item_valid_r == '0)));
    end
    fin_slot = finalize[1] && !finalize[0];
  end

  always_comb begin
    item_valid_nxt = item_valid_r;
    item_nxt       = item_r;
    fin_done_upd   = fin_done_r;

    // one item leaves per grant, truncation first
    if (i_tr_grant) begin
      for (int i = ITEM_MAX - 1; i >= 0; i--) begin
        if (item_valid_r[i]) begin
          item_valid_nxt    = item_valid_r;
          item_valid_nxt[i] = 1'b0;
        end
      end
    end

    if (finalize != '0) begin
      item_valid_nxt[0] = ended_upd[fin_slot];
      item_nxt[0].bin   = COARSE_BIN + trunc_bin_upd[fin_slot];
      item_nxt[0].bank  = trunc_bank_upd[fin_slot];
      for (int e = 0; e < ENTRY_MAX; e++) begin
        item_valid_nxt[1+e] = entry_valid_upd[fin_slot][e]
                              && !(ended_upd[fin_slot]
                                   && (entry_start_upd[fin_slot][e] > trunc_bin_upd[fin_slot]));
        item_nxt[1+e].bin = entry_tbin_upd[fin_slot][e];
        item_nxt[1+e].bank = entry_bank_upd[fin_slot][e];
      end
      fin_done_upd[fin_slot] = 1'b1;
    end
  end

  always_comb begin
    o_tr_req  = (item_valid_r != '0);
    o_tr_item = item_r[ITEM_MAX-1];
    for (int i = ITEM_MAX - 1; i >= 0; i--) begin
      if (item_valid_r[i]) begin
        o_tr_item = item_r[i];
      end
    end
  end

  // ==========================================================================
  // State registers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offered_r     <= '0;
      kept_r        <= '0;
      ended_r       <= '0;
      entry_valid_r <= '0;
      fin_done_r    <= '1;
      item_valid_r  <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (i_start[s]) begin
          offered_r[s]     <= '0;
          kept_r[s]        <= '0;
          ended_r[s]       <= 1'b0;
          entry_valid_r[s] <= '0;
          fin_done_r[s]    <= 1'b0;
        end else begin
          offered_r[s]     <= offered_upd[s];
          kept_r[s]        <= kept_upd[s];
          ended_r[s]       <= ended_upd[s];
          entry_valid_r[s] <= entry_valid_upd[s];
          fin_done_r[s]    <= fin_done_upd[s];
        end
      end
      item_valid_r <= item_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    trunc_bin_r   <= trunc_bin_upd;
    trunc_bank_r  <= trunc_bank_upd;
    entry_start_r <= entry_start_upd;
    entry_tbin_r  <= entry_tbin_upd;
    entry_bank_r  <= entry_bank_upd;
    item_r        <= item_nxt;
  end

  // ==========================================================================
  // Pending per bank
  // ==========================================================================

  always_comb begin
    o_pending = '0;
    for (int s = 0; s < 2; s++) begin
      if (!fin_done_r[s]) begin
        o_pending[i_slot_bank[s]] = 1'b1;
      end
    end
    for (int i = 0; i < ITEM_MAX; i++) begin
      if (item_valid_r[i]) begin
        o_pending[item_r[i].bank] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  // Increments are registered once to keep the 32-bit adders off the pick
  // path. The clear pulse comes one cycle after its write and restarts the
  // counters from the increments of both cycles, which the previous
  // increments keep.
  assign inc_notkept = removed + QCNT_W'(arrive_space || arrive_discard);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_offered_r   <= 1'b0;
      inc_accepted_r  <= 1'b0;
      inc_trunc_r     <= 1'b0;
      inc_notkept_r   <= '0;
      prev_offered_r  <= 1'b0;
      prev_accepted_r <= 1'b0;
      prev_trunc_r    <= 1'b0;
      prev_notkept_r  <= '0;
      cnt_offered_r   <= '0;
      cnt_accepted_r  <= '0;
      cnt_trunc_r     <= '0;
      cnt_notkept_r   <= '0;
    end else begin
      inc_offered_r   <= i_offer_valid;
      inc_accepted_r  <= i_grant;
      inc_trunc_r     <= (finalize != '0) && ended_upd[fin_slot];
      inc_notkept_r   <= inc_notkept;
      prev_offered_r  <= inc_offered_r;
      prev_accepted_r <= inc_accepted_r;
      prev_trunc_r    <= inc_trunc_r;
      prev_notkept_r  <= inc_notkept_r;
      if (i_cnt_clear) begin
        cnt_offered_r  <= sat_add(CNT32_W'(prev_offered_r), CNT32_W'(inc_offered_r));
        cnt_accepted_r <= sat_add(CNT32_W'(prev_accepted_r), CNT32_W'(inc_accepted_r));
        cnt_trunc_r    <= sat_add(CNT32_W'(prev_trunc_r), CNT32_W'(inc_trunc_r));
        cnt_notkept_r  <= sat_add(CNT32_W'(prev_notkept_r), CNT32_W'(inc_notkept_r));
      end else begin
        cnt_offered_r  <= sat_add(cnt_offered_r, CNT32_W'(inc_offered_r));
        cnt_accepted_r <= sat_add(cnt_accepted_r, CNT32_W'(inc_accepted_r));
        cnt_trunc_r    <= sat_add(cnt_trunc_r, CNT32_W'(inc_trunc_r));
        cnt_notkept_r  <= sat_add(cnt_notkept_r, CNT32_W'(inc_notkept_r));
      end
    end
  end

  function automatic logic [CNT32_W-1:0] sat_add(input logic [CNT32_W-1:0] value,
                                                 input logic [CNT32_W-1:0] inc);
    logic [CNT32_W:0] sum;
    sum     = {1'b0, value} + {1'b0, inc};
    sat_add = sum[CNT32_W] ? '1 : sum[CNT32_W-1:0];
  endfunction

  assign o_cnt_offered  = cnt_offered_r;
  assign o_cnt_accepted = cnt_accepted_r;
  assign o_cnt_trunc    = cnt_trunc_r;
  assign o_cnt_notkept  = cnt_notkept_r;

  assign o_prev_offered  = prev_offered_r;
  assign o_prev_accepted = prev_accepted_r;
  assign o_prev_trunc    = prev_trunc_r;
  assign o_prev_notkept  = prev_notkept_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifdef FORMAL
`ifndef ADMIT_NO_GUARANTEE
  // guaranteed events never arrive to a full queue
  always_comb begin
    if (i_rst_n && i_offer_valid && arrive_open && arrive_g) begin
      assert (!arrive_full);
    end
  end
`endif

`ifndef ADMIT_NO_RULES
  // Prefix rule as implemented. A slot that refused an event takes no
  // further event, and after a removal none of its later events is queued.
  logic [1:0] removed_ghost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      removed_ghost_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (i_start[s]) begin
          removed_ghost_r[s] <= 1'b0;
        end else if ((removed != '0) && (head.slot == s[0])) begin
          removed_ghost_r[s] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n && fifo_push) begin
      assert (!ended_r[fifo_entry.slot]);
    end
    for (int s = 0; s < 2; s++) begin
      if (i_rst_n && removed_ghost_r[s]) begin
        assert (ended_r[s] && (queued[s] == queued_g[s]));
      end
    end
  end
`endif

  // queue occupancy lemmas that make the guarantee inductive
  logic            cur;
  logic            older;
  logic [QCNT_W:0] total;

  assign cur   = i_cur_parity;
  assign older = !i_cur_parity;
  assign total = {1'b0, queued[0]} + {1'b0, queued[1]};

  always_comb begin
    if (i_rst_n) begin
      assert (total <= {1'b0, DEPTH_Q});
      assert (queued_g[0] <= queued[0] && queued_g[1] <= queued[1]);
      assert (queued_g[0] <= QCNT_W'(i_slot_g[0]) && queued_g[1] <= QCNT_W'(i_slot_g[1]));
      if (queued[older] != '0 && queued[cur] != '0) begin
        assert (head.slot == older);
      end
      if (!i_cur_live) begin
        assert (queued[older] == '0);
      end
      if (i_cur_live && (offered_r[cur] != '1)) begin
        assert (queued[cur] <= QCNT_W'(offered_r[cur]));
      end
      if (i_cur_live && (offered_r[cur] != '0)) begin
        assert (queued[older] == queued_g[older]);
      end
      if (i_cur_live && ended_r[cur]) begin
        assert (offered_r[cur] != '0);
      end
    end
  end
`endif

`ifndef SYNTHESIS
  // ==========================================================================
  // Prefix check on the accepted events
  // ==========================================================================

  // Independent of the queue, the first CAP offers of each shot slot are
  // kept, and the n-th grant of a shot must be its n-th offer. Once an event
  // is not kept, no later event of its shot can then be accepted.
  localparam int SEEN_W = $clog2(CAP + 1);
  localparam int SEEN_IDX_W = $clog2(CAP);
  localparam logic [SEEN_W-1:0] SEEN_CAP = SEEN_W'(CAP);

  offer_t [           1:0][   CAP-1:0] seen_offer_r;
  logic   [           1:0][SEEN_W-1:0] seen_offered_r;
  logic   [           1:0][SEEN_W-1:0] seen_granted_r;
  logic                                seen_slot;
  logic   [SEEN_IDX_W-1:0]             seen_next;
  logic                                seen_store;

  assign seen_slot = i_offer.parity;
  assign seen_store = i_offer_valid && !i_start[seen_slot] && (seen_offered_r[seen_slot] < SEEN_CAP);
  assign seen_next = SEEN_IDX_W'(seen_granted_r[head.slot]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_offered_r <= '0;
      seen_granted_r <= '0;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (i_start[s]) begin
          seen_offered_r[s] <= '0;
          seen_granted_r[s] <= '0;
        end else begin
          if (seen_store && (seen_slot == s[0])) begin
            seen_offered_r[s] <= seen_offered_r[s] + 1'b1;
          end
          if (i_grant && (head.slot == s[0]) && (seen_granted_r[s] != SEEN_CAP)) begin
            seen_granted_r[s] <= seen_granted_r[s] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (seen_store) begin
      seen_offer_r[seen_slot][SEEN_IDX_W'(seen_offered_r[seen_slot])] <= i_offer;
    end
  end

  property p_accepted_prefix;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_grant |-> (seen_granted_r[head.slot] < seen_offered_r[head.slot])
                  && (seen_offer_r[head.slot][seen_next].bin == head.bin)
                  && (seen_offer_r[head.slot][seen_next].bank == head.bank);
  endproperty
  a_accepted_prefix :
  assert property (p_accepted_prefix);

  logic removal_slot;
  assign removal_slot = head.slot;

  property p_guarantee_space;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_offer_valid && arrive_open && arrive_g) |-> !arrive_full;
  endproperty
  a_guarantee_space :
  assert property (p_guarantee_space);

  property p_guarantee_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_offer_valid && arrive_open && arrive_g) |-> arrive_push;
  endproperty
  a_guarantee_kept :
  assert property (p_guarantee_kept);

  // prefix rule: an ended shot takes no further event
  property p_no_push_after_end;
    @(posedge i_clk) disable iff (!i_rst_n)
      (fifo_push && !i_start[fifo_entry.slot]) |-> !ended_r[fifo_entry.slot];
  endproperty
  a_no_push_after_end :
  assert property (p_no_push_after_end);

  // prefix rule: no non-guaranteed entry of a shot is left behind a removed one
  property p_removal_clears_slot;
    @(posedge i_clk) disable iff (!i_rst_n) (removed != '0) |=> (queued[$past(
        removal_slot
    )] == queued_g[$past(
        removal_slot
    )]) || ($past(
        i_start
    ) != '0);
  endproperty
  a_removal_clears_slot :
  assert property (p_removal_clears_slot);

  property p_offer_in_shot;
    @(posedge i_clk) disable iff (!i_rst_n) i_offer_valid |-> arrive_open;
  endproperty
  a_offer_in_shot :
  assert property (p_offer_in_shot);

  property p_current_alone;
    @(posedge i_clk) disable iff (!i_rst_n) fifo_tail |-> queued[arrive_slot] == '0;
  endproperty
  a_current_alone :
  assert property (p_current_alone);

  property p_cap;
    @(posedge i_clk) disable iff (!i_rst_n) kept_r[0] <= CAP_K && kept_r[1] <= CAP_K;
  endproperty
  a_cap :
  assert property (p_cap);

  property p_entry_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_entry_valid |-> !entry_valid_r[i_entry.parity][ENTRY_MAX-1];
  endproperty
  a_entry_room :
  assert property (p_entry_room);

  property p_entry_before_final;
    @(posedge i_clk) disable iff (!i_rst_n) i_entry_valid |-> !fin_done_r[i_entry.parity];
  endproperty
  a_entry_before_final :
  assert property (p_entry_before_final);

  property p_retire_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_retire != '0 && finalize != '0) |-> item_valid_r == '0;
  endproperty
  a_retire_room :
  assert property (p_retire_room);

  property p_one_finalize;
    @(posedge i_clk) disable iff (!i_rst_n) finalize != 2'b11;
  endproperty
  a_one_finalize :
  assert property (p_one_finalize);

  property p_grant_head;
    @(posedge i_clk) disable iff (!i_rst_n) i_grant |-> (o_g_req || o_pool_req);
  endproperty
  a_grant_head :
  assert property (p_grant_head);

  property p_bank_of_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
      fifo_push |-> fifo_entry.bank == i_slot_bank[fifo_entry.slot];
  endproperty
  a_bank_of_slot :
  assert property (p_bank_of_slot);
`endif

endmodule

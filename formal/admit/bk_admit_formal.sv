// ============================================================================
// bk_admit_formal.sv : admission prefix and guarantee proof harness
// ============================================================================

module bk_admit_formal
  import bk_pkg::*;
#(
    parameter int PORT_GAP = 4,
    parameter logic [3:0] CHECK_MASK = 4'b1111,
    parameter int SHOT_GAP = MIN_SHOT_CYC
) (
    input logic                              i_clk,
    input logic [        3:0]                i_offer_valid,
    input logic                              i_shot_start,
    input logic                              i_shot_live,
    input logic                              i_shot_bank,
    input logic [  CTX_W-1:0]                i_shot_ctx,
    input logic [NUM_CTX-1:0][      G_W-1:0] i_ctx_g,
    input logic [NUM_CTX-1:0][QUANTUM_W-1:0] i_ctx_quantum,
    input logic [        3:0]                i_watch
);

  localparam int CH = 4;
  localparam int SID_W = 5;
  localparam int IDX_W = 5;
  localparam int GAP_W = 7;

  localparam logic [IDX_W-1:0] IDX_LAST = '1;
  localparam logic [2:0] PORT_SPAN = 3'(PORT_GAP - 1);
  localparam logic [GAP_W-1:0] SHOT_SPAN = GAP_W'(SHOT_GAP - 1);
  localparam logic [SID_W-1:0] STALE = SID_W'(3);

  // ==========================================================================
  // Reset and environment state
  // ==========================================================================

  // The proof starts from this initial value, which only the formal tools see.

  /* verilator lint_off PROCASSINIT */

  logic                                init_r = 1'b1;

  /* verilator lint_on PROCASSINIT */
  logic                                rst_n;
  logic                                live_r;
  logic                                parity_r;
  logic                                bank_r;
  logic       [  SID_W-1:0]            sid_r;
  logic       [     CH-1:0][IDX_W-1:0] idx_r;
  logic       [     CH-1:0][      2:0] port_gap_r;
  logic       [  GAP_W-1:0]            shot_gap_r;

  admit_ctx_t [NUM_CTX-1:0]            ctx;
  shot_t                               shot;
  offer_t     [     CH-1:0]            offer;
  logic                                upd_valid;
  hupd_t                               upd;
  logic                                tr_valid;
  hupd_t                               tr;
  logic       [        1:0]            pending;
  logic       [CNT32_W-1:0]            cnt_offered;
  logic       [CNT32_W-1:0]            cnt_accepted;
  logic       [CNT32_W-1:0]            cnt_trunc;
  logic       [CNT32_W-1:0]            cnt_notkept;

  assign rst_n = !init_r;

  logic unused_outputs;
  assign unused_outputs = ^{
    upd.bank, tr_valid, tr, pending, cnt_offered, cnt_accepted, cnt_trunc, cnt_notkept, i_watch
  };

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // shot tracking, offers in the marker cycle belong to the ending shot
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      live_r     <= 1'b0;
      parity_r   <= 1'b1;
      bank_r     <= 1'b0;
      sid_r      <= '0;
      idx_r      <= '0;
      port_gap_r <= '1;
      shot_gap_r <= '1;
    end else begin
      for (int c = 0; c < CH; c++) begin
        if (i_offer_valid[c]) begin
          port_gap_r[c] <= '0;
          idx_r[c]      <= idx_r[c] + 1'b1;
        end else if (port_gap_r[c] != '1) begin
          port_gap_r[c] <= port_gap_r[c] + 1'b1;
        end
      end
      if (shot_gap_r != '1) begin
        shot_gap_r <= shot_gap_r + 1'b1;
      end
      if (i_shot_start) begin
        shot_gap_r <= '0;
        live_r     <= i_shot_live;
        idx_r      <= '0;
        if (i_shot_live) begin
          parity_r <= !parity_r;
          bank_r   <= i_shot_bank;
          sid_r    <= sid_r + 1'b1;
        end
      end
    end
  end

  always_comb begin
    ctx = '0;
    for (int k = 0; k < NUM_CTX; k++) begin
      ctx[k].g       = i_ctx_g[k];
      ctx[k].quantum = i_ctx_quantum[k];
    end
    shot        = '0;
    shot.live   = i_shot_live;
    shot.parity = !parity_r;
    shot.bank   = i_shot_bank;
    shot.ctx    = i_shot_ctx;
    for (int c = 0; c < CH; c++) begin
      offer[c].bin    = {sid_r, idx_r[c]};
      offer[c].parity = parity_r;
      offer[c].bank   = bank_r;
    end
  end

  // ==========================================================================
  // Assumptions, from the TDC and sequencer contracts
  // ==========================================================================

  always_comb begin
    assume (!init_r || (i_offer_valid == '0 && !i_shot_start));
    for (int k = 0; k < NUM_CTX; k++) begin
      assume (i_ctx_g[k] <= bk_admit_pkg::G_LIMIT);
      assume (i_ctx_quantum[k] != '0);
    end
    assume (!i_shot_start || (shot_gap_r >= SHOT_SPAN));
    for (int c = 0; c < CH; c++) begin
      assume (!i_offer_valid[c] || (port_gap_r[c] >= PORT_SPAN));
      assume (!i_offer_valid[c] || live_r);
      assume (!i_offer_valid[c] || (idx_r[c] != IDX_LAST));
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  bk_admit #(
      .ENG_CH (CH),
      .CH_BASE(0)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (rst_n),
      .i_ctx         (ctx),
      .i_shot_start  (i_shot_start),
      .i_shot        (shot),
      .i_offer_valid (i_offer_valid),
      .i_offer       (offer),
      .i_entry_valid ('0),
      .i_entry       ('0),
      .o_upd_valid   (upd_valid),
      .o_upd         (upd),
      .o_tr_valid    (tr_valid),
      .o_tr          (tr),
      .o_pending     (pending),
      .i_cnt_sel     ('0),
      .i_cnt_clear   (1'b0),
      .o_cnt_offered (cnt_offered),
      .o_cnt_accepted(cnt_accepted),
      .o_cnt_trunc   (cnt_trunc),
      .o_cnt_notkept (cnt_notkept)
  );

  // ==========================================================================
  // Prefix check on the update stream
  // ==========================================================================

  // Each kept event carries its shot number and offer index. Per channel the
  // kept events of a shot must be offers 0, 1, 2 ... with no gap, so once an
  // offer is not kept no later offer of that shot can appear.
  logic [   CH-1:0][SID_W-1:0] seen_sid_r;
  logic [   CH-1:0][IDX_W-1:0] seen_next_r;
  logic [   CH-1:0]            seen_fresh_r;
  logic [SID_W-1:0]            upd_sid;
  logic [IDX_W-1:0]            upd_idx;
  logic [      1:0]            upd_ch;
  logic                        upd_new;
  logic                        prefix_ok;

  assign upd_sid   = upd.bin[IDX_W+:SID_W];
  assign upd_idx   = upd.bin[IDX_W-1:0];
  assign upd_ch    = upd.ch[1:0];
  assign upd_new   = seen_fresh_r[upd_ch] || (upd_sid != seen_sid_r[upd_ch]);
  assign prefix_ok = upd_new ? (upd_idx == '0) : (upd_idx == seen_next_r[upd_ch]);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      seen_sid_r   <= '0;
      seen_next_r  <= '0;
      seen_fresh_r <= '1;
    end else begin
      for (int c = 0; c < CH; c++) begin
        if ((sid_r - seen_sid_r[c]) >= STALE) begin
          seen_fresh_r[c] <= 1'b1;
        end
      end
      if (upd_valid) begin
        seen_sid_r[upd_ch]   <= upd_sid;
        seen_next_r[upd_ch]  <= upd_idx + 1'b1;
        seen_fresh_r[upd_ch] <= 1'b0;
      end
    end
  end

`ifndef ADMIT_NO_PREFIX
  always_comb begin
    if (rst_n && upd_valid && CHECK_MASK[upd_ch]) begin
      assert (prefix_ok);
    end
  end

  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  // The kept stream of a channel is the update register followed by the
  // queue. Every tag in it chains onto the one before, the first onto the
  // last update seen, and the next offer of the open shot onto the last tag.
  localparam int TAGS = 1 + FIFO_DEPTH;
  localparam logic [SID_W-1:0] WINDOW = SID_W'(2);
  localparam logic [SID_W-1:0] ONE_SHOT = SID_W'(1);

  always_comb begin
    if (rst_n) begin
      assert (parity_r == !sid_r[0]);
      if (!u_dut.marker_r) begin
        assert (u_dut.cur_live_r == live_r);
        assert (!live_r || (u_dut.cur_parity_r == parity_r));
      end else begin
        assert (u_dut.shot_live_r == live_r);
        assert (!live_r || (u_dut.shot_parity_r == parity_r));
      end
    end
  end

  for (genvar c = 0; c < CH; c++) begin : g_lemma
    localparam logic [1:0] CH_INDEX = 2'(c);
    localparam logic CHECKED = CHECK_MASK[c];
    logic [ TAGS-1:0]            tag_valid;
    logic [ TAGS-1:0][SID_W-1:0] tag_sid;
    logic [ TAGS-1:0][IDX_W-1:0] tag_idx;
    logic [ TAGS-1:0]            tag_front;
    logic [SID_W-1:0]            offer_sid;
    logic [IDX_W-1:0]            offer_idx;
    logic [IDX_W-1:0]            next_offer;
    logic [IDX_W-1:0]            next_open;
    logic                        first_done;

    // expected next index of a shot, from the last tag or the last update
    function automatic logic [IDX_W-1:0] expect_next(input logic [SID_W-1:0] sid);
      expect_next = '0;
      if (!seen_fresh_r[c] && (seen_sid_r[c] == sid)) begin
        expect_next = seen_next_r[c];
      end
      for (int j = 0; j < TAGS; j++) begin
        if (tag_valid[j] && (tag_sid[j] == sid)) begin
          expect_next = tag_idx[j] + 1'b1;
        end
      end
    endfunction

    always_comb begin
      tag_valid    = '0;
      tag_sid      = '0;
      tag_idx      = '0;
      tag_front    = '0;
      tag_valid[0] = upd_valid && (upd_ch == CH_INDEX);
      tag_sid[0]   = upd_sid;
      tag_idx[0]   = upd_idx;
      for (int k = 0; k < FIFO_DEPTH; k++) begin
        tag_valid[k+1] = (4'(unsigned'(k)) < u_dut.g_lane[c].u_lane.u_fifo.count);
        {tag_sid[k+1], tag_idx[k+1]} = u_dut.g_lane[c].u_lane.u_fifo.mem_r[
            u_dut.g_lane[c].u_lane.u_fifo.rd_r + 3'(unsigned'(k))].bin;
        tag_front[k+1] = (4'(unsigned'(k)) < u_dut.g_lane[c].u_lane.u_fifo.queued_r[
            u_dut.g_lane[c].u_lane.u_fifo.head_slot]);
      end
      offer_sid  = u_dut.offer_r[c].bin[IDX_W+:SID_W];
      offer_idx  = u_dut.offer_r[c].bin[IDX_W-1:0];
      next_offer = expect_next(offer_sid);
      next_open  = expect_next(sid_r);
    end

    always_comb begin
      first_done = 1'b0;
      if (rst_n && CHECKED) begin
        // window of live shots and slot of each queued tag
        for (int j = 0; j < TAGS; j++) begin
          if (tag_valid[j]) begin
            assert ((sid_r - tag_sid[j]) <= WINDOW);
          end
          if (tag_valid[j] && ((sid_r - tag_sid[j]) == WINDOW)) begin
            assert ((j == 0) ? (shot_gap_r <= 7'd1) : (shot_gap_r == '0));
          end
          if (j > 0 && tag_valid[j]) begin
            assert (!tag_sid[j][0] == (tag_front[j] ? u_dut.g_lane[c].u_lane.u_fifo.head_slot
                                                   : !u_dut.g_lane[c].u_lane.u_fifo.head_slot));
          end
        end
        if (!seen_fresh_r[c]) begin
          assert ((sid_r - seen_sid_r[c]) <= STALE);
        end
        if (!seen_fresh_r[c] && ((sid_r - seen_sid_r[c]) == STALE)) begin
          assert (shot_gap_r == '0);
        end
        if (u_dut.offer_valid_r[c]) begin
          assert ((sid_r - offer_sid) <= ONE_SHOT);
        end
        if (u_dut.offer_valid_r[c] && (sid_r != offer_sid)) begin
          assert (shot_gap_r == '0);
        end

        // chain
        for (int j = 1; j < TAGS; j++) begin
          if (tag_valid[j] && tag_valid[j-1]) begin
            if (tag_sid[j] == tag_sid[j-1]) begin
              assert (tag_idx[j] == tag_idx[j-1] + 1'b1);
            end else begin
              assert (tag_idx[j] == '0);
              assert ((tag_sid[j] - tag_sid[j-1]) <= WINDOW);
            end
          end
        end

        // first tag against the last update seen
        for (int j = 0; j < 2; j++) begin
          if (!first_done && tag_valid[j]) begin
            first_done = 1'b1;
            if (seen_fresh_r[c] || (tag_sid[j] != seen_sid_r[c])) begin
              assert (tag_idx[j] == '0);
              assert (seen_fresh_r[c] || ((tag_sid[j] - seen_sid_r[c]) <= WINDOW));
            end else begin
              assert (tag_idx[j] == seen_next_r[c]);
            end
          end
        end

        // registered offer and next offer of an open shot
        if (u_dut.offer_valid_r[c] && u_dut.cur_live_r
            && (u_dut.cur_parity_r == u_dut.offer_r[c].parity)
            && !u_dut.g_lane[c].u_lane.ended_r[u_dut.offer_r[c].parity]) begin
          assert (offer_idx == next_offer);
          assert (u_dut.offer_r[c].parity == !offer_sid[0]);
        end
        if (u_dut.offer_valid_r[c] && live_r && (sid_r == offer_sid)) begin
          assert (idx_r[c] == offer_idx + 1'b1);
        end
        if (!u_dut.offer_valid_r[c] && live_r && !u_dut.marker_r
            && !u_dut.g_lane[c].u_lane.ended_r[parity_r]) begin
          assert (idx_r[c] == next_open);
        end
      end
    end
  end
`endif

`ifdef ADMIT_PROGRESS
  // ==========================================================================
  // Guaranteed service within a bound
  // ==========================================================================

  // A guaranteed head waits behind at most one head of every other channel.
  // A guaranteed entry has at most 2 G_MAX - 1 entries ahead of it, all of
  // them guaranteed, and reaches o_upd two cycles after its grant at most.
  localparam int HEAD_BOUND = CH;
  localparam int AHEAD_MAX = 2 * G_MAX - 1;
  localparam int OFFER_BOUND = 2 * G_MAX * CH + 2;
  localparam int TIMER_W = 6;
  localparam int POS_W = 4;
  localparam int QCNT_W = bk_admit_pkg::QCNT_W;
  localparam int QPTR_W = bk_admit_pkg::QPTR_W;
  localparam logic [1:0] HEAD_LAST = 2'(HEAD_BOUND - 1);
  localparam logic [TIMER_W-1:0] TIMER_LIMIT = TIMER_W'(OFFER_BOUND);
  localparam logic [POS_W-1:0] POS_LIMIT = POS_W'(AHEAD_MAX);

  logic [G_W-1:0]                             g_open_r;
  logic [ CH-1:0][           1:0]             g_wait_r;
  logic [ CH-1:0]                             g_req;
  logic [ CH-1:0]                             grant;
  logic [ CH-1:0]                             offer_g;

  // queue state of every lane, for the lemmas
  logic [ CH-1:0][    QCNT_W-1:0]             lane_count;
  logic [ CH-1:0][    QCNT_W-1:0]             lane_removed;
  logic [ CH-1:0][           1:0][QCNT_W-1:0] lane_queued;
  logic [ CH-1:0][           1:0][QCNT_W-1:0] lane_queued_g;
  logic [ CH-1:0]                             lane_head_slot;
  logic [ CH-1:0][    QPTR_W-1:0]             lane_rd;
  logic [ CH-1:0][FIFO_DEPTH-1:0][HBIN_W-1:0] lane_bin;

  logic [ CH-1:0][         G_W:0]             lane_offered;
  logic [ CH-1:0]                             lane_within_g;
  logic [ CH-1:0]                             lane_ended;

  for (genvar c = 0; c < CH; c++) begin : g_view
    assign lane_ended[c] = u_dut.g_lane[c].u_lane.ended_r[u_dut.cur_parity_r];
    assign lane_within_g[c] = (u_dut.g_lane[c].u_lane.offered_r[u_dut.cur_parity_r]
                               <= u_dut.slot_g_r[u_dut.cur_parity_r]);
    assign lane_offered[c] = {1'b0, u_dut.g_lane[c].u_lane.offered_r[parity_r]}
                             + (G_W + 1)'(u_dut.offer_valid_r[c]
                                          && (u_dut.offer_r[c].parity == parity_r));
    assign g_req[c] = u_dut.g_req[c];
    assign grant[c] = u_dut.grant[c];
    assign lane_count[c] = u_dut.g_lane[c].u_lane.count;
    assign lane_removed[c] = u_dut.g_lane[c].u_lane.removed;
    assign lane_queued[c] = u_dut.g_lane[c].u_lane.queued;
    assign lane_queued_g[c] = u_dut.g_lane[c].u_lane.queued_g;
    assign lane_head_slot[c] = u_dut.g_lane[c].u_lane.u_fifo.head_slot;
    assign lane_rd[c] = u_dut.g_lane[c].u_lane.u_fifo.rd_r;
    for (genvar k = 0; k < FIFO_DEPTH; k++) begin : g_entry
      assign lane_bin[c][k] = u_dut.g_lane[c].u_lane.u_fifo.mem_r[k].bin;
    end
    assign offer_g[c] = i_offer_valid[c] && (idx_r[c] < IDX_W'(g_open_r));
  end

  // G of the open shot, and the wait of every guaranteed head
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      g_open_r <= '0;
      g_wait_r <= '0;
    end else begin
      if (i_shot_start && i_shot_live) begin
        g_open_r <= i_ctx_g[i_shot_ctx];
      end
      for (int c = 0; c < CH; c++) begin
        g_wait_r[c] <= (g_req[c] && !grant[c]) ? g_wait_r[c] + 1'b1 : '0;
      end
    end
  end

  // watched offer, picked by the solver among the guaranteed ones
  logic               watch_r;
  logic [        1:0] watch_ch_r;
  logic [ HBIN_W-1:0] watch_bin_r;
  logic               watch_slot_r;
  logic [TIMER_W-1:0] timer_r;
  logic [  POS_W-1:0] pos_r;
  logic               popped_r;
  logic [        1:0] marks_r;
  logic               watch_start;
  logic [        1:0] watch_pick;
  logic               watch_served;
  logic               watch_pop;

  always_comb begin
    watch_start = 1'b0;
    watch_pick  = '0;
    for (int c = CH - 1; c >= 0; c--) begin
      if (i_watch[c] && offer_g[c]) begin
        watch_start = !watch_r;
        watch_pick  = 2'(c);
      end
    end
  end

  assign watch_served = watch_r && popped_r;
  assign watch_pop = watch_r && (timer_r >= TIMER_W'(2)) && !popped_r && grant[watch_ch_r]
                     && (pos_r == '0);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      watch_r      <= 1'b0;
      watch_ch_r   <= '0;
      watch_bin_r  <= '0;
      watch_slot_r <= 1'b0;
      timer_r      <= '0;
      pos_r        <= '0;
      popped_r     <= 1'b0;
      marks_r      <= '0;
    end else if (watch_start) begin
      watch_r      <= 1'b1;
      watch_ch_r   <= watch_pick;
      watch_bin_r  <= {sid_r, idx_r[watch_pick]};
      watch_slot_r <= parity_r;
      timer_r      <= TIMER_W'(1);
      pos_r        <= '0;
      popped_r     <= 1'b0;
      marks_r      <= 2'(i_shot_start);
    end else if (watch_r) begin
      if (watch_served) begin
        watch_r <= 1'b0;
      end
      if (timer_r != '1) begin
        timer_r <= timer_r + 1'b1;
      end
      if (i_shot_start && (marks_r != '1)) begin
        marks_r <= marks_r + 1'b1;
      end

      // entries ahead, once written and until popped
      if (timer_r == TIMER_W'(1)) begin
        pos_r <= POS_W'(lane_count[watch_ch_r] - lane_removed[watch_ch_r]
                        - QCNT_W'(grant[watch_ch_r]));
      end else if (grant[watch_ch_r] && (pos_r != '0)) begin
        pos_r <= pos_r - 1'b1;
      end
      if (watch_pop) begin
        popped_r <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int c = 0; c < CH; c++) begin
        assert (g_wait_r[c] != HEAD_LAST || !g_req[c] || grant[c]);
      end
      assert (!watch_r || (timer_r <= TIMER_LIMIT));
    end
  end

  // ==========================================================================
  // Lemmas for the progress induction
  // ==========================================================================

  // cycles since each slot's shot ended, saturating
  logic [1:0][GAP_W-1:0] since_end_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      since_end_r <= '1;
    end else begin
      for (int s = 0; s < 2; s++) begin
        if (i_shot_start && live_r && (parity_r == s[0])) begin
          since_end_r[s] <= '0;
        end else if (since_end_r[s] != '1) begin
          since_end_r[s] <= since_end_r[s] + 1'b1;
        end
      end
    end
  end

  logic [1:0] after_last;
  logic [QCNT_W-1:0] back_ahead;

  assign after_last = 2'(u_dut.g_last_r);
  assign back_ahead = lane_queued[watch_ch_r][!watch_slot_r];

  always_comb begin
    if (rst_n) begin
      assert (u_dut.g_last_r < 4'(CH));
      assert (parity_r == !sid_r[0]);
      if (!u_dut.marker_r) begin
        assert (u_dut.cur_live_r == live_r);
        assert (!live_r || (u_dut.cur_parity_r == parity_r));
        assert (!live_r || (u_dut.slot_g_r[parity_r] == g_open_r));
      end else begin
        assert (u_dut.shot_live_r == live_r);
        assert (!live_r || (u_dut.shot_parity_r == parity_r));
        assert (!live_r || (u_dut.shot_g_r == g_open_r));
      end
      assert (g_open_r <= bk_admit_pkg::G_LIMIT);

      // offered count of the open shot against the offer index
      for (int c = 0; c < CH; c++) begin
        if (live_r && !u_dut.marker_r) begin
          if (idx_r[c] < IDX_W'(7)) begin
            assert (IDX_W'(lane_offered[c]) == idx_r[c]);
          end else begin
            assert (lane_offered[c] >= (G_W + 1)'(7));
          end
        end
      end

      // no event past G of the current shot is queued before G were offered
      for (int c = 0; c < CH; c++) begin
        if (u_dut.cur_live_r && lane_within_g[c]) begin
          assert (lane_queued[c][u_dut.cur_parity_r] == lane_queued_g[c][u_dut.cur_parity_r]);
          assert (!lane_ended[c]);
        end
      end

      // an ended shot's guaranteed entries lead the queue and drain within
      // G_MAX turns of the guaranteed round robin
      for (int s = 0; s < 2; s++) begin
        if (!(live_r && (parity_r == s[0]))) begin
          assert (since_end_r[s] >= shot_gap_r);
        end
      end
      for (int c = 0; c < CH; c++) begin
        for (int s = 0; s < 2; s++) begin
          if (!(live_r && (parity_r == s[0])) && (lane_queued_g[c][s] != '0)) begin
            if (since_end_r[s] != '0) begin
              assert (lane_head_slot[c] == s[0]);
              assert ({1'b0, since_end_r[s]} <= 8'd1
                      + 8'(HEAD_BOUND * (G_MAX - int'(lane_queued_g[c][s])))
                      + {6'b0, g_wait_r[c]});
            end
          end
        end
      end

      // a waiting head loses only to the channels ahead of it in the turn
      for (int c = 0; c < CH; c++) begin
        if (g_req[c] && (g_wait_r[c] != '0)) begin
          assert ({1'b0, g_wait_r[c]} + {1'b0, 2'(2'(c) - after_last - 2'd1)} <= 3'(CH - 1));
        end
      end

      if (watch_r) begin
        assert (marks_r <= 2'd1);
        assert (timer_r != '0);
        if (marks_r != '0) begin
          assert (({1'b0, shot_gap_r} + 1'b1) <= (GAP_W + 1)'(timer_r));
        end
        if (timer_r == TIMER_W'(1)) begin
          assert (u_dut.offer_valid_r[watch_ch_r]);
          assert (u_dut.offer_r[watch_ch_r].bin == watch_bin_r);
          assert (u_dut.offer_r[watch_ch_r].parity == watch_slot_r);
          assert (!popped_r);
        end else if (!popped_r) begin
          assert (pos_r <= POS_LIMIT);
          assert (QCNT_W'(pos_r) < lane_count[watch_ch_r]);
          assert (lane_bin[watch_ch_r][lane_rd[watch_ch_r]+QPTR_W'(pos_r)] == watch_bin_r);
          if (lane_head_slot[watch_ch_r] == watch_slot_r) begin
            assert (QCNT_W'(pos_r) < lane_queued_g[watch_ch_r][watch_slot_r]);
          end else begin
            assert (back_ahead == lane_queued_g[watch_ch_r][!watch_slot_r]);
            assert (QCNT_W'(pos_r) >= back_ahead);
            assert ((QCNT_W'(pos_r) - back_ahead) < lane_queued_g[watch_ch_r][watch_slot_r]);
          end
          assert ({2'b0, timer_r} <= 8'd2 + 8'(HEAD_BOUND * (AHEAD_MAX - int'(pos_r)))
                  + {6'b0, g_wait_r[watch_ch_r]});
        end else begin
          assert (upd_valid && (upd_ch == watch_ch_r) && (upd.bin == watch_bin_r));
        end
      end
    end
  end
`endif

`ifdef ADMIT_NOTKEPT
  // ==========================================================================
  // Not-kept increment
  // ==========================================================================

  // The removed entries and a refused arrival of one cycle are added in the
  // width of a queue count, which the occupancy lemmas keep from wrapping.
  localparam int NOTKEPT_W = bk_admit_pkg::QCNT_W + 1;

  for (genvar c = 0; c < CH; c++) begin : g_notkept
    logic [NOTKEPT_W-1:0] notkept_sum;

    assign notkept_sum = NOTKEPT_W'(u_dut.g_lane[c].u_lane.removed)
                         + NOTKEPT_W'(u_dut.g_lane[c].u_lane.arrive_space
                                         || u_dut.g_lane[c].u_lane.arrive_discard);

    always_comb begin
      if (rst_n) begin
        a_notkept_whole : assert (notkept_sum == NOTKEPT_W'(u_dut.g_lane[c].u_lane.inc_notkept));
      end
    end
  end
`endif

endmodule

// ============================================================================
// bk_shot_seq.sv : laser trigger, periods, interleave and rate limit
// ============================================================================

module bk_shot_seq
  import bk_pkg::*;
#(
    parameter int MIN_INTERVAL = RATE_MIN_INTERVAL,
    parameter int BUCKET_DEPTH = RATE_BUCKET_DEPTH,
    parameter int REFILL_CYC   = RATE_REFILL_CYC
) (
    input logic i_clk,
    input logic i_rst_n,

    // commands, one-cycle pulses
    input logic        i_enable,
    input logic        i_stop,
    input logic        i_abort,
    input logic        i_dither_en,
    input logic [15:0] i_dither_seed,

    // contexts
    input  seq_ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic     [  CTX_W-1:0] i_ctx_cur,
    output logic     [NUM_CTX-1:0] o_ctx_busy,
    output logic                   o_col_boundary,

    // bank state
    input logic       i_init_done,
    input logic [1:0] i_bank_clear,

    // laser
    output logic             o_laser_trig,
    output logic [COL_W-1:0] o_column,

    // shots and periods
    output logic      o_shot_start,
    output shot_t     o_shot,
    output logic      o_acq_bank,
    output logic      o_col_done,
    output col_info_t o_col_info,

    // status
    output seq_state_e               o_state,
    output logic       [CNT32_W-1:0] o_idle_cycles,
    output logic                     o_overrun,
    output logic                     o_stopped,

    // columns an abort ends before their zoom pass
    output logic       o_lost_valid,
    output logic [1:0] o_lost_count
);

  localparam int GAP_W = 8;

  // Decisions are registered, so the shot timer is compared one cycle early
  // for a shot inside a period and three cycles early for a boundary.
  localparam int GAP_SHOT = MIN_SHOT_CYC - 1;
  localparam int GAP_BOUNDARY = MIN_SHOT_CYC - 3;

  typedef enum logic [1:0] {
    LAUNCH_NONE   = 2'd0,
    LAUNCH_STROBE = 2'd1,
    LAUNCH_BIND   = 2'd2
  } launch_e;

  // ==========================================================================
  // Registers
  // ==========================================================================

  seq_state_e                                state_r;
  seq_state_e                                state_nxt;
  logic                                      enable_pend_r;
  logic                                      dither_en_r;
  logic       [DITHER_W-1:0]                 dither_r;
  logic       [   GAP_W-1:0]                 gap_r;
  launch_e                                   launch_r;
  logic                                      launch_coarse_r;
  logic                                      first_col_r;
  logic                                      next_bank_r;
  logic       [        15:0]                 seq_count_r;

  // running period
  logic                                      period_active_r;
  logic                                      col_bank_r;
  logic                                      col_drop_r;
  logic                                      col_overrun_r;
  logic                                      zoom_turn_r;
  logic                                      parity_r;

  // coarse pass of column k
  logic                                      coarse_valid_r;
  col_ref_t                                  coarse_r;
  logic       [ SHOTS_W-1:0]                 coarse_total_r;
  logic       [ SHOTS_W-1:0]                 coarse_count_r;

  // zoom pass of column k-2
  logic                                      zoom_valid_r;
  col_ref_t                                  zoom_r;
  logic       [ SHOTS_W-1:0]                 zoom_total_r;
  logic       [ SHOTS_W-1:0]                 zoom_count_r;

  // column k-1, zoom pass of the next period
  logic                                      queued_valid_r;
  col_ref_t                                  queued_r;

  // held boundary
  logic                                      hold_seen_r;
  logic                                      hold_overrun_r;

  // finished period
  logic                                      done_pend_r;
  col_info_t                                 done_info_r;

  // context use per bank, coarse [0] and zoom [1]
  logic       [         1:0]                 bank_busy_r;
  logic       [         1:0]                 bank_low_r;
  logic       [         1:0][1:0]            bank_used_r;
  logic       [         1:0][1:0][CTX_W-1:0] bank_ctx_r;

  // outputs
  logic                                      trig_r;
  logic       [   COL_W-1:0]                 column_r;
  logic                                      shot_start_r;
  shot_t                                     shot_r;
  logic                                      acq_bank_r;
  logic                                      acq_move_r;
  logic                                      col_done_r;
  col_info_t                                 col_info_r;
  logic       [ CNT32_W-1:0]                 idle_r;
  logic       [ CNT32_W-1:0]                 late_r;
  logic                                      overrun_r;
  logic                                      stopped_r;
  logic                                      lost_valid_r;
  logic       [         1:0]                 lost_count_r;

  // ==========================================================================
  // Dither and rate limit
  // ==========================================================================

  logic                                      start;
  logic                                      take_enable;
  logic                                      fire;
  logic       [   COL_W-1:0]                 fire_col;
  logic       [DITHER_W-1:0]                 dither_next;
  logic       [COLS_MAX-1:0]                 ready_now;
  logic       [COLS_MAX-1:0]                 ready_soon;

  bk_seq_lfsr u_lfsr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_load  (take_enable),
      .i_seed  (i_dither_seed),
      .i_step  (fire),
      .o_dither(dither_next)
  );

  bk_seq_rate #(
      .MIN_INTERVAL(MIN_INTERVAL),
      .BUCKET_DEPTH(BUCKET_DEPTH),
      .REFILL_CYC  (REFILL_CYC)
  ) u_rate (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_fire      (fire),
      .i_fire_col  (fire_col),
      .o_ready_now (ready_now),
      .o_ready_soon(ready_soon)
  );

  // ==========================================================================
  // Next shot inside a period
  // ==========================================================================

  logic             in_run;
  logic             stopping;
  logic             aborting;
  logic             coarse_left;
  logic             zoom_left;
  logic             period_full;
  logic             pick_zoom;
  logic [COL_W-1:0] shot_col;

  assign in_run = (state_r == SEQ_RUN);
  assign stopping = (state_r == SEQ_STOPPING);
  assign aborting = (state_r == SEQ_ABORTING);

  // zoom first, then alternate, then the rest of the longer pass
  assign coarse_left = coarse_valid_r && (coarse_count_r < coarse_total_r);
  assign zoom_left = zoom_valid_r && (zoom_count_r < zoom_total_r);
  assign period_full = !coarse_left && !zoom_left;
  assign pick_zoom = zoom_left && (zoom_turn_r || !coarse_left);
  assign shot_col = pick_zoom ? zoom_r.addr : coarse_r.addr;

  // ==========================================================================
  // Period boundary
  // ==========================================================================

  logic             timer_shot;
  logic             timer_boundary;
  logic             timer_idle;
  logic             period_due;
  logic             want_period;
  logic             bank_ok;
  logic             hold_bank;
  logic             strobe_go;
  logic             shot_go;
  logic             first_go;
  logic             marker_go;
  logic             end_go;
  logic             late;
  logic             idle_add;
  logic [CNT32_W:0] idle_sum;
  logic [      6:0] columns_new;
  logic [  COL_W:0] addr_inc;
  logic [COL_W-1:0] addr_new;
  logic [COL_W-1:0] lead_col;

  assign timer_shot = (gap_r >= GAP_W'(GAP_SHOT) + GAP_W'(dither_r));
  assign timer_boundary = (gap_r >= GAP_W'(GAP_BOUNDARY) + GAP_W'(dither_r));
  assign timer_idle = (gap_r >= GAP_W'(MIN_SHOT_CYC) + GAP_W'(dither_r));

  // coarse address from the current context, bound in the bind cycle
  assign columns_new = i_ctx[i_ctx_cur].columns;
  assign addr_inc = {1'b0, coarse_r.addr} + 1'b1;
  assign addr_new = (first_col_r || addr_inc >= columns_new) ? '0 : addr_inc[COL_W-1:0];

  // The first shot of a period is the queued zoom column when there is one,
  // otherwise the new coarse column. Its rate is checked at the decision and
  // again at the bind, because a commit at the strobe can move the coarse
  // address of a period without a zoom pass.
  assign lead_col = queued_valid_r ? queued_r.addr : addr_new;

  // a stopped run only starts periods for queued zoom passes
  assign period_due = (launch_r == LAUNCH_NONE) && (!period_active_r || period_full);
  assign want_period = period_due && (in_run || (stopping && queued_valid_r));
  assign bank_ok = i_bank_clear[next_bank_r];
  assign hold_bank = want_period && in_run && timer_boundary && !bank_ok;
  assign strobe_go     = want_period && timer_boundary && bank_ok && ready_soon[lead_col]
                         && !(in_run && i_stop) && !i_abort;

  // triggers and the end marker
  assign first_go = (launch_r == LAUNCH_BIND) && ready_now[lead_col] && !i_abort;
  assign shot_go   = (in_run || stopping) && period_active_r && !period_full && timer_shot
                     && ready_now[shot_col] && !i_abort;
  assign marker_go = period_active_r && (launch_r == LAUNCH_NONE) && timer_shot
                     && (aborting || (stopping && period_full && !queued_valid_r));
  assign fire = first_go || shot_go;
  assign fire_col = first_go ? lead_col : shot_col;

  // drained after a stop or an abort
  assign end_go = (stopping || aborting) && !period_active_r && !queued_valid_r
                  && (launch_r == LAUNCH_NONE) && !done_pend_r && !col_done_r && !acq_move_r
                  && (i_bank_clear == 2'b11);

  // Late cycles are kept aside and added only with a trigger of a period
  // that has a coarse pass. An abort, or a stop that leaves only zoom-only
  // periods, then discards the wait it cut short. The first trigger of a run
  // has no earliest time and is never counted.
  assign late = timer_idle && (in_run || stopping);
  assign idle_add = fire && !first_col_r && (first_go ? launch_coarse_r : coarse_valid_r);
  assign idle_sum = {1'b0, idle_r} + {1'b0, late_r} + (CNT32_W + 1)'(late);

  // An abort loses the running coarse column and the queued one. The zoom
  // column of the aborted period is left out, because it reaches the range
  // estimator with its drop flag and the record buffer counts it there.
  logic       abort_take;
  logic [1:0] lost_count;

  assign abort_take = i_abort && (in_run || stopping);
  assign lost_count = 2'(coarse_valid_r) + 2'(queued_valid_r);

  // ==========================================================================
  // State
  // ==========================================================================

  assign take_enable = i_enable && !i_stop && !i_abort
                       && ((state_r == SEQ_IDLE) || (state_r == SEQ_INIT));
  assign start       = ((state_r == SEQ_IDLE) && take_enable)
                       || ((state_r == SEQ_INIT) && i_init_done
                           && (enable_pend_r || take_enable));

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      SEQ_INIT: begin
        if (i_init_done) begin
          state_nxt = start ? SEQ_RUN : SEQ_IDLE;
        end
      end
      SEQ_IDLE: begin
        if (start) begin
          state_nxt = SEQ_RUN;
        end
      end
      SEQ_RUN: begin
        if (i_abort) begin
          state_nxt = SEQ_ABORTING;
        end else if (i_stop) begin
          state_nxt = SEQ_STOPPING;
        end
      end
      SEQ_STOPPING: begin
        if (i_abort) begin
          state_nxt = SEQ_ABORTING;
        end else if (end_go) begin
          state_nxt = SEQ_IDLE;
        end
      end
      SEQ_ABORTING: begin
        if (end_go) begin
          state_nxt = SEQ_IDLE;
        end
      end
      default: begin
        state_nxt = SEQ_INIT;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= SEQ_INIT;
      enable_pend_r <= 1'b0;
      dither_en_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;

      // enable during the init clear waits for it
      if (state_r != SEQ_INIT || i_init_done) begin
        enable_pend_r <= 1'b0;
      end else if (i_stop || i_abort) begin
        enable_pend_r <= 1'b0;
      end else if (take_enable) begin
        enable_pend_r <= 1'b1;
      end

      if (take_enable) begin
        dither_en_r <= i_dither_en;
      end
    end
  end

  // ==========================================================================
  // Shot timer and launch
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r           <= '1;
      dither_r        <= '0;
      launch_r        <= LAUNCH_NONE;
      launch_coarse_r <= 1'b0;
      first_col_r     <= 1'b1;
      next_bank_r     <= 1'b0;
    end else begin
      if (fire) begin
        gap_r    <= '0;
        dither_r <= dither_en_r ? dither_next : '0;
      end else if (gap_r != '1) begin
        gap_r <= gap_r + 1'b1;
      end

      // the bind waits only for a coarse address moved by a commit
      unique case (launch_r)
        LAUNCH_NONE:   launch_r <= strobe_go ? LAUNCH_STROBE : LAUNCH_NONE;
        LAUNCH_STROBE: launch_r <= i_abort ? LAUNCH_NONE : LAUNCH_BIND;
        LAUNCH_BIND:   launch_r <= (first_go || i_abort) ? LAUNCH_NONE : LAUNCH_BIND;
        default:       launch_r <= LAUNCH_NONE;
      endcase

      if (strobe_go) begin
        launch_coarse_r <= in_run;
      end

      // a stop in the first period skips the period that has no pass
      if (start) begin
        first_col_r <= 1'b1;
        next_bank_r <= 1'b0;
      end else if (first_go) begin
        first_col_r <= 1'b0;
        next_bank_r <= !next_bank_r;
      end else if (marker_go && stopping && coarse_valid_r) begin
        next_bank_r <= !next_bank_r;
      end
    end
  end

  // ==========================================================================
  // Running period
  // ==========================================================================

  col_info_t col_info_cur;
  col_ref_t  coarse_new;
  logic      period_drop;
  logic      lead_zoom;

  // Both columns of the period. An absent column reads as zero apart from
  // the drop flag, which an abort sets on both so that either one tells the
  // DSP to discard the period. The zoom column also carries the hold of its
  // coarse boundary, stored with it two periods earlier.
  assign period_drop = col_drop_r || aborting || i_abort;

  always_comb begin
    col_info_cur      = '0;
    col_info_cur.bank = col_bank_r;

    if (coarse_valid_r) begin
      col_info_cur.coarse         = coarse_r;
      col_info_cur.coarse.overrun = col_overrun_r;
    end
    col_info_cur.coarse.valid = coarse_valid_r;
    col_info_cur.coarse.drop  = period_drop;

    if (zoom_valid_r) begin
      col_info_cur.zoom         = zoom_r;
      col_info_cur.zoom.overrun = zoom_r.overrun || col_overrun_r;
    end
    col_info_cur.zoom.valid = zoom_valid_r;
    col_info_cur.zoom.drop  = period_drop;
  end

  always_comb begin
    coarse_new         = '0;
    coarse_new.valid   = 1'b1;
    coarse_new.addr    = addr_new;
    coarse_new.seq     = seq_count_r;
    coarse_new.ctx     = i_ctx_cur;
    coarse_new.overrun = hold_overrun_r;
  end

  assign lead_zoom = queued_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_active_r <= 1'b0;
      col_bank_r      <= 1'b0;
      col_drop_r      <= 1'b0;
      col_overrun_r   <= 1'b0;
      zoom_turn_r     <= 1'b0;
      parity_r        <= 1'b0;
      coarse_valid_r  <= 1'b0;
      coarse_r        <= '0;
      coarse_total_r  <= '0;
      coarse_count_r  <= '0;
      zoom_valid_r    <= 1'b0;
      zoom_r          <= '0;
      zoom_total_r    <= '0;
      zoom_count_r    <= '0;
      queued_valid_r  <= 1'b0;
      queued_r        <= '0;
      seq_count_r     <= '0;
      hold_seen_r     <= 1'b0;
      hold_overrun_r  <= 1'b0;
      done_pend_r     <= 1'b0;
      done_info_r     <= '0;
    end else begin
      done_pend_r <= 1'b0;

      if (first_go) begin
        period_active_r <= 1'b1;
        col_bank_r <= next_bank_r;
        col_drop_r <= 1'b0;
        col_overrun_r <= hold_overrun_r;
        zoom_turn_r <= !lead_zoom;
        parity_r <= !parity_r;

        // column k-2 fires its zoom pass, column k-1 waits for its own
        zoom_valid_r <= queued_valid_r;
        zoom_r <= queued_r;
        zoom_total_r    <= (i_ctx[queued_r.ctx].shots_zoom == '0) ? SHOTS_W'(1)
                           : i_ctx[queued_r.ctx].shots_zoom;
        zoom_count_r <= SHOTS_W'(lead_zoom);
        queued_valid_r <= coarse_valid_r;
        queued_r <= coarse_r;

        coarse_valid_r <= launch_coarse_r;
        coarse_r <= coarse_new;
        coarse_total_r  <= (i_ctx[i_ctx_cur].shots_coarse == '0) ? SHOTS_W'(1)
                           : i_ctx[i_ctx_cur].shots_coarse;
        coarse_count_r <= SHOTS_W'(!lead_zoom);
        if (launch_coarse_r) begin
          seq_count_r <= seq_count_r + 1'b1;
        end

        if (period_active_r) begin
          done_pend_r <= 1'b1;
          done_info_r <= col_info_cur;
        end
      end else if (shot_go) begin
        zoom_turn_r <= !pick_zoom;
        parity_r    <= !parity_r;
        if (pick_zoom) begin
          zoom_count_r <= zoom_count_r + 1'b1;
        end else begin
          coarse_count_r <= coarse_count_r + 1'b1;
        end
      end else if (marker_go) begin
        period_active_r <= 1'b0;
        parity_r        <= !parity_r;
        done_pend_r     <= 1'b1;
        done_info_r     <= col_info_cur;

        // a stop in the first period leaves column 0 waiting for its zoom
        queued_valid_r  <= coarse_valid_r && stopping;
        queued_r        <= coarse_r;
        coarse_valid_r  <= 1'b0;
        zoom_valid_r    <= 1'b0;
      end

      if (period_active_r && !first_go && i_abort) begin
        col_drop_r <= 1'b1;
      end
      if (i_abort || start) begin
        queued_valid_r <= 1'b0;
      end

      // one overrun per held boundary
      if (start || first_go) begin
        hold_seen_r    <= 1'b0;
        hold_overrun_r <= 1'b0;
      end else if (hold_bank) begin
        hold_seen_r    <= 1'b1;
        hold_overrun_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Contexts in use
  // ==========================================================================

  // A bank's columns keep their contexts until the bank has been seen dirty
  // and then cleared again, so a stale cleared flag at the start of the
  // period never frees a slot early.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_busy_r[bank] <= 1'b0;
        bank_low_r[bank]  <= 1'b0;
        bank_used_r[bank] <= '0;
        bank_ctx_r[bank]  <= '0;
      end else if (first_go && next_bank_r == 1'(bank)) begin
        bank_busy_r[bank]   <= 1'b1;
        bank_low_r[bank]    <= 1'b0;
        bank_used_r[bank]   <= {queued_valid_r, launch_coarse_r};
        bank_ctx_r[bank][0] <= i_ctx_cur;
        bank_ctx_r[bank][1] <= queued_r.ctx;
      end else if (bank_busy_r[bank]) begin
        if (!i_bank_clear[bank]) begin
          bank_low_r[bank] <= 1'b1;
        end else if (bank_low_r[bank] && !(period_active_r && col_bank_r == 1'(bank))) begin
          bank_busy_r[bank] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    o_ctx_busy = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int pass = 0; pass < 2; pass++) begin
        if (bank_busy_r[bank] && bank_used_r[bank][pass]) begin
          o_ctx_busy[bank_ctx_r[bank][pass]] = 1'b1;
        end
      end
    end
    if (coarse_valid_r) begin
      o_ctx_busy[coarse_r.ctx] = 1'b1;
    end
    if (zoom_valid_r) begin
      o_ctx_busy[zoom_r.ctx] = 1'b1;
    end
    if (queued_valid_r) begin
      o_ctx_busy[queued_r.ctx] = 1'b1;
    end
  end

  // ==========================================================================
  // Laser, shot and period outputs
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trig_r       <= 1'b0;
      column_r     <= '0;
      shot_start_r <= 1'b0;
      shot_r       <= '0;
      acq_bank_r   <= 1'b0;
      acq_move_r   <= 1'b0;
      col_done_r   <= 1'b0;
      col_info_r   <= '0;
      idle_r       <= '0;
      late_r       <= '0;
      overrun_r    <= 1'b0;
      stopped_r    <= 1'b0;
      lost_valid_r <= 1'b0;
      lost_count_r <= '0;
    end else begin
      trig_r       <= fire;
      shot_start_r <= fire || marker_go;

      if (fire) begin
        column_r <= fire_col;
      end

      if (first_go) begin
        shot_r.live   <= 1'b1;
        shot_r.zoom   <= lead_zoom;
        shot_r.parity <= !parity_r;
        shot_r.bank   <= next_bank_r;
        shot_r.ctx    <= lead_zoom ? queued_r.ctx : i_ctx_cur;
        shot_r.first  <= 1'b1;
        acq_bank_r    <= next_bank_r;
      end else if (shot_go) begin
        shot_r.live   <= 1'b1;
        shot_r.zoom   <= pick_zoom;
        shot_r.parity <= !parity_r;
        shot_r.bank   <= col_bank_r;
        shot_r.ctx    <= pick_zoom ? zoom_r.ctx : coarse_r.ctx;
        shot_r.first  <= 1'b0;
      end else if (marker_go) begin
        shot_r.live   <= 1'b0;
        shot_r.zoom   <= 1'b0;
        shot_r.parity <= !parity_r;
        shot_r.bank   <= !col_bank_r;
        shot_r.ctx    <= coarse_valid_r ? coarse_r.ctx : zoom_r.ctx;
        shot_r.first  <= 1'b0;
      end

      // After the last shot the acquisition bank moves off the last period's
      // bank, so the engines can release it. The move waits until the other
      // bank is cleared, because the DSP may still be reading it.
      if (first_go) begin
        acq_move_r <= 1'b0;
      end else if (marker_go) begin
        acq_move_r <= 1'b1;
      end else if (acq_move_r && i_bank_clear[!acq_bank_r]) begin
        acq_move_r <= 1'b0;
        acq_bank_r <= !acq_bank_r;
      end

      // an abort in the cycle before col_done drops the finished period too
      col_done_r <= done_pend_r;
      if (done_pend_r) begin
        col_info_r             <= done_info_r;
        col_info_r.coarse.drop <= done_info_r.coarse.drop || i_abort;
        col_info_r.zoom.drop   <= done_info_r.zoom.drop || i_abort;
      end

      if (idle_add) begin
        idle_r <= idle_sum[CNT32_W] ? '1 : idle_sum[CNT32_W-1:0];
      end
      if (fire || start) begin
        late_r <= '0;
      end else if (late && late_r != '1) begin
        late_r <= late_r + 1'b1;
      end

      overrun_r <= hold_bank && !hold_seen_r;
      stopped_r <= end_go;

      lost_valid_r <= abort_take && (lost_count != '0);
      lost_count_r <= abort_take ? lost_count : '0;
    end
  end

  assign o_col_boundary = (launch_r == LAUNCH_STROBE);
  // A synchronous reset clears the trigger flop only at the next edge, so the
  // output is also gated by the reset, to avoid a pulse in the first reset cycle.
  assign o_laser_trig   = trig_r && i_rst_n;
  assign o_column       = column_r;
  assign o_shot_start   = shot_start_r;
  assign o_shot         = shot_r;
  assign o_acq_bank     = acq_bank_r;
  assign o_col_done     = col_done_r;
  assign o_col_info     = col_info_r;
  assign o_state        = state_r;
  assign o_idle_cycles  = idle_r;
  assign o_overrun      = overrun_r;
  assign o_stopped      = stopped_r;
  assign o_lost_valid   = lost_valid_r;
  assign o_lost_count   = lost_count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic [GAP_W-1:0] since_trig_r;
  logic             trig_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      since_trig_r <= '0;
      trig_seen_r  <= 1'b0;
    end else if (o_laser_trig) begin
      since_trig_r <= GAP_W'(1);
      trig_seen_r  <= 1'b1;
    end else if (since_trig_r != '1) begin
      since_trig_r <= since_trig_r + 1'b1;
    end
  end

  // rate limit seen at the laser, per column
  localparam int CHECK_GAP_W = $clog2(MIN_INTERVAL + 1);
  localparam int CHECK_TOKEN_W = $clog2(BUCKET_DEPTH + 1);
  localparam int CHECK_REFILL_W = $clog2(REFILL_CYC);

  logic [CHECK_REFILL_W-1:0]                    check_refill_r;
  logic                                         check_tick_r;
  logic [      COLS_MAX-1:0]                    check_seen_r;
  logic [      COLS_MAX-1:0][  CHECK_GAP_W-1:0] check_since_r;
  logic [      COLS_MAX-1:0][CHECK_TOKEN_W-1:0] check_tokens_r;

  // The trigger leaves one cycle after the decision, so the refill tick is
  // delayed by one cycle to keep the bucket in step.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_refill_r <= '0;
      check_tick_r   <= 1'b0;
    end else begin
      check_refill_r <= (check_refill_r == CHECK_REFILL_W'(REFILL_CYC - 1)) ? '0
                        : check_refill_r + 1'b1;
      check_tick_r <= (check_refill_r == CHECK_REFILL_W'(REFILL_CYC - 1));
    end
  end

  for (genvar col = 0; col < COLS_MAX; col++) begin : g_check
    logic hit;
    logic refill;

    assign hit = o_laser_trig && (o_column == COL_W'(col));
    assign refill = check_tick_r && (check_tokens_r[col] != CHECK_TOKEN_W'(BUCKET_DEPTH));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        check_seen_r[col]   <= 1'b0;
        check_since_r[col]  <= '0;
        check_tokens_r[col] <= CHECK_TOKEN_W'(BUCKET_DEPTH);
      end else begin
        if (hit) begin
          check_seen_r[col]  <= 1'b1;
          check_since_r[col] <= CHECK_GAP_W'(1);
        end else if (check_since_r[col] != CHECK_GAP_W'(MIN_INTERVAL)) begin
          check_since_r[col] <= check_since_r[col] + 1'b1;
        end
        check_tokens_r[col] <= check_tokens_r[col] + CHECK_TOKEN_W'(refill) - CHECK_TOKEN_W'(hit);
      end
    end
  end

  a_rate_interval :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_laser_trig && check_seen_r[o_column]
    |-> check_since_r[o_column] == CHECK_GAP_W'(MIN_INTERVAL));
  a_rate_bucket :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_laser_trig |-> check_tokens_r[o_column] != '0);
  a_trig_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_laser_trig && trig_seen_r |-> since_trig_r >= GAP_W'(MIN_SHOT_CYC));
  a_marker_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot_start && !o_shot.live |-> since_trig_r >= GAP_W'(MIN_SHOT_CYC));
  a_trig_is_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_laser_trig == (o_shot_start && o_shot.live));
  a_strobe_bind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_boundary && !i_abort |=> launch_r == LAUNCH_BIND);
  a_bind_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    first_go |=> o_laser_trig && o_shot.first);
  a_bind_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    launch_r == LAUNCH_BIND && !first_go && !i_abort |-> !queued_valid_r && !first_col_r);
  // After a reset of one cycle the previous cycle still holds the values from
  // before the reset, so the properties that look back skip the first cycle.
  a_column_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !o_laser_trig |-> $stable(o_column));
  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {first_go, shot_go, marker_go}
  ));
  a_boundary_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe_go |-> i_bank_clear[next_bank_r]);
  a_coarse_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    coarse_valid_r |-> coarse_count_r <= coarse_total_r);
  a_zoom_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    zoom_valid_r |-> zoom_count_r <= zoom_total_r);
  a_period_has_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    period_active_r |-> coarse_valid_r || zoom_valid_r);
  a_period_columns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_done |-> o_col_info.coarse.valid || o_col_info.zoom.valid);

  // the columns of a period keep their contexts until its col_done
  a_coarse_ctx_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_done && o_col_info.coarse.valid |-> o_ctx_busy[o_col_info.coarse.ctx]);
  a_zoom_ctx_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_done && o_col_info.zoom.valid |-> o_ctx_busy[o_col_info.zoom.ctx]);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {SEQ_INIT, SEQ_IDLE, SEQ_RUN, SEQ_STOPPING, SEQ_ABORTING});
  a_idle_at_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && $changed(o_idle_cycles) |-> o_laser_trig);
  // Every bound column ends once, as the zoom column of a period record or
  // as a lost column, so none is alive when the sequencer is idle. Four are
  // alive from a bind until the col_done of the period it closes.
  logic [2:0] check_live_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_live_r <= '0;
    end else begin
      check_live_r <= check_live_r + 3'(first_go && launch_coarse_r)
                      - 3'(o_col_done && o_col_info.zoom.valid)
                      - 3'(o_lost_count);
    end
  end

  a_live_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) check_live_r <= 3'd4);
  a_none_live_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_IDLE || state_r == SEQ_INIT) |-> check_live_r == '0);
  a_lost_on_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lost_valid |-> $past(
      i_abort
  ) && $past(
      in_run || stopping
  ));
  a_lost_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_lost_valid |-> o_lost_count inside {2'd1, 2'd2});
  a_lost_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_lost_valid |-> o_lost_count == '0);
  a_abort_no_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    aborting |-> !first_go && !strobe_go && !queued_valid_r);
  a_coarse_in_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) coarse_valid_r |-> period_active_r);
  a_no_trig_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_IDLE || state_r == SEQ_INIT) |-> !fire && !marker_go);
`endif
  // verilog_format: on

endmodule

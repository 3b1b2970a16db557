// ============================================================================
// bk_shot_seq.sv : laser trigger, columns, periods and rate limit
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
    input  ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic [  CTX_W-1:0] i_ctx_cur,
    output logic [NUM_CTX-1:0] o_ctx_busy,
    output logic               o_col_boundary,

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
    output logic                     o_stopped
);

  localparam int GAP_W = 8;

  // Decisions are registered, so the shot timer is compared one cycle early
  // for a shot inside a column and three cycles early for a boundary.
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

  seq_state_e                           state_r;
  seq_state_e                           state_nxt;
  logic                                 enable_pend_r;
  logic                                 dither_en_r;
  logic       [DITHER_W-1:0]            dither_r;
  logic       [   GAP_W-1:0]            gap_r;
  launch_e                              launch_r;
  logic                                 first_col_r;
  logic                                 next_bank_r;
  logic       [        15:0]            seq_count_r;

  // running column
  logic                                 col_active_r;
  logic       [   COL_W-1:0]            col_addr_r;
  logic       [        15:0]            col_seq_r;
  logic       [   CTX_W-1:0]            col_ctx_r;
  logic                                 col_bank_r;
  logic                                 col_drop_r;
  logic                                 col_overrun_r;
  logic       [ SHOTS_W-1:0]            col_shots_r;
  logic       [ SHOTS_W-1:0]            shot_count_r;
  logic                                 parity_r;

  // held boundary
  logic                                 hold_seen_r;
  logic                                 hold_overrun_r;

  // finished column
  logic                                 done_pend_r;
  col_info_t                            done_info_r;

  // context use per bank
  logic       [         1:0]            bank_busy_r;
  logic       [         1:0]            bank_low_r;
  logic       [         1:0][CTX_W-1:0] bank_ctx_r;

  // outputs
  logic                                 trig_r;
  logic       [   COL_W-1:0]            column_r;
  logic                                 shot_start_r;
  shot_t                                shot_r;
  logic                                 acq_bank_r;
  logic                                 acq_move_r;
  logic                                 col_done_r;
  col_info_t                            col_info_r;
  logic       [ CNT32_W-1:0]            idle_r;
  logic                                 overrun_r;
  logic                                 stopped_r;

  // ==========================================================================
  // Dither and rate limit
  // ==========================================================================

  logic                                 start;
  logic                                 take_enable;
  logic                                 fire;
  logic       [   COL_W-1:0]            fire_col;
  logic       [DITHER_W-1:0]            dither_next;
  logic       [COLS_MAX-1:0]            ready_now;
  logic       [COLS_MAX-1:0]            ready_soon;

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
  // Shot and boundary decisions
  // ==========================================================================

  logic             in_run;
  logic             stopping;
  logic             aborting;
  logic             col_full;
  logic             want_column;
  logic             timer_shot;
  logic             timer_boundary;
  logic             timer_idle;
  logic             bank_ok;
  logic [COL_W-1:0] step_addr;
  logic             rate_boundary;
  logic             hold_bank;
  logic             strobe_go;
  logic             shot_go;
  logic             first_go;
  logic             marker_go;
  logic             end_go;
  logic             idle_count;
  logic [      6:0] columns_new;
  logic [  COL_W:0] addr_inc;
  logic [COL_W-1:0] addr_new;

  assign in_run = (state_r == SEQ_RUN);
  assign stopping = (state_r == SEQ_STOPPING);
  assign aborting = (state_r == SEQ_ABORTING);
  assign col_full = (shot_count_r >= col_shots_r);

  assign timer_shot = (gap_r >= GAP_W'(GAP_SHOT) + GAP_W'(dither_r));
  assign timer_boundary = (gap_r >= GAP_W'(GAP_BOUNDARY) + GAP_W'(dither_r));
  assign timer_idle = (gap_r >= GAP_W'(MIN_SHOT_CYC) + GAP_W'(dither_r));

  // next column
  assign want_column = in_run && (launch_r == LAUNCH_NONE) && (!col_active_r || col_full);
  assign bank_ok = i_bank_clear[next_bank_r];
  assign step_addr = first_col_r ? '0 : col_addr_r + 1'b1;
  assign rate_boundary = ready_soon[0] && ready_soon[step_addr];
  assign hold_bank = want_column && timer_boundary && !bank_ok;
  assign strobe_go     = want_column && timer_boundary && bank_ok && rate_boundary
                         && !i_stop && !i_abort;

  // column address from the context bound in this cycle
  assign columns_new = i_ctx[i_ctx_cur].columns;
  assign addr_inc = {1'b0, col_addr_r} + 1'b1;
  assign addr_new = (first_col_r || addr_inc >= columns_new) ? '0 : addr_inc[COL_W-1:0];

  // triggers and the end marker
  assign first_go = (launch_r == LAUNCH_BIND) && !i_abort;
  assign shot_go   = (in_run || stopping) && col_active_r && !col_full && timer_shot
                     && ready_now[col_addr_r] && !i_abort;
  assign marker_go = col_active_r && (launch_r == LAUNCH_NONE) && timer_shot
                     && (aborting || (stopping && col_full));
  assign fire = first_go || shot_go;
  assign fire_col = first_go ? addr_new : col_addr_r;

  // drained after a stop or an abort
  assign end_go = (stopping || aborting) && !col_active_r && (launch_r == LAUNCH_NONE)
                  && !done_pend_r && !col_done_r && !acq_move_r && (i_bank_clear == 2'b11);

  // The first trigger of a run has no earliest time, so idle cycles are
  // counted only between triggers of one run.
  assign idle_count = timer_idle && !first_col_r && col_active_r
                      && (in_run || (stopping && !col_full));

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
      gap_r       <= '1;
      dither_r    <= '0;
      launch_r    <= LAUNCH_NONE;
      first_col_r <= 1'b1;
      next_bank_r <= 1'b0;
    end else begin
      if (fire) begin
        gap_r    <= '0;
        dither_r <= dither_en_r ? dither_next : '0;
      end else if (gap_r != '1) begin
        gap_r <= gap_r + 1'b1;
      end

      unique case (launch_r)
        LAUNCH_NONE:   launch_r <= strobe_go ? LAUNCH_STROBE : LAUNCH_NONE;
        LAUNCH_STROBE: launch_r <= i_abort ? LAUNCH_NONE : LAUNCH_BIND;
        default:       launch_r <= LAUNCH_NONE;
      endcase

      if (start) begin
        first_col_r <= 1'b1;
        next_bank_r <= 1'b0;
      end else if (first_go) begin
        first_col_r <= 1'b0;
        next_bank_r <= !next_bank_r;
      end
    end
  end

  // ==========================================================================
  // Running column
  // ==========================================================================

  col_info_t col_info_cur;

  always_comb begin
    col_info_cur         = '0;
    col_info_cur.addr    = col_addr_r;
    col_info_cur.seq     = col_seq_r;
    col_info_cur.ctx     = col_ctx_r;
    col_info_cur.bank    = col_bank_r;
    col_info_cur.drop    = col_drop_r || aborting || i_abort;
    col_info_cur.overrun = col_overrun_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_active_r   <= 1'b0;
      col_addr_r     <= '0;
      col_seq_r      <= '0;
      col_ctx_r      <= '0;
      col_bank_r     <= 1'b0;
      col_drop_r     <= 1'b0;
      col_overrun_r  <= 1'b0;
      col_shots_r    <= '0;
      shot_count_r   <= '0;
      seq_count_r    <= '0;
      parity_r       <= 1'b0;
      hold_seen_r    <= 1'b0;
      hold_overrun_r <= 1'b0;
      done_pend_r    <= 1'b0;
      done_info_r    <= '0;
    end else begin
      done_pend_r <= 1'b0;

      if (first_go) begin
        col_active_r <= 1'b1;
        col_addr_r <= addr_new;
        col_seq_r <= seq_count_r;
        col_ctx_r <= i_ctx_cur;
        col_bank_r <= next_bank_r;
        col_drop_r <= 1'b0;
        col_overrun_r <= hold_overrun_r;
        col_shots_r   <= (i_ctx[i_ctx_cur].shots_coarse == '0) ? SHOTS_W'(1)
                         : i_ctx[i_ctx_cur].shots_coarse;
        shot_count_r <= SHOTS_W'(1);
        seq_count_r <= seq_count_r + 1'b1;
        parity_r <= !parity_r;
        if (col_active_r) begin
          done_pend_r <= 1'b1;
          done_info_r <= col_info_cur;
        end
      end else if (shot_go) begin
        shot_count_r <= shot_count_r + 1'b1;
        parity_r     <= !parity_r;
      end else if (marker_go) begin
        col_active_r <= 1'b0;
        parity_r     <= !parity_r;
        done_pend_r  <= 1'b1;
        done_info_r  <= col_info_cur;
      end

      if (col_active_r && !first_go && i_abort) begin
        col_drop_r <= 1'b1;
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

  // A bank's column keeps its context until the bank has been seen dirty and
  // then cleared again, so a stale cleared flag at the start of the period
  // never frees the slot early.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bank_busy_r[bank] <= 1'b0;
        bank_low_r[bank]  <= 1'b0;
        bank_ctx_r[bank]  <= '0;
      end else if (first_go && next_bank_r == 1'(bank)) begin
        bank_busy_r[bank] <= 1'b1;
        bank_low_r[bank]  <= 1'b0;
        bank_ctx_r[bank]  <= i_ctx_cur;
      end else if (bank_busy_r[bank]) begin
        if (!i_bank_clear[bank]) begin
          bank_low_r[bank] <= 1'b1;
        end else if (bank_low_r[bank] && !(col_active_r && col_bank_r == 1'(bank))) begin
          bank_busy_r[bank] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    o_ctx_busy = '0;
    for (int bank = 0; bank < 2; bank++) begin
      if (bank_busy_r[bank]) begin
        o_ctx_busy[bank_ctx_r[bank]] = 1'b1;
      end
    end
    if (col_active_r) begin
      o_ctx_busy[col_ctx_r] = 1'b1;
    end
  end

  // ==========================================================================
  // Laser, shot and column outputs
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
      overrun_r    <= 1'b0;
      stopped_r    <= 1'b0;
    end else begin
      trig_r       <= fire;
      shot_start_r <= fire || marker_go;

      if (first_go) begin
        column_r      <= addr_new;
        shot_r.live   <= 1'b1;
        shot_r.zoom   <= 1'b0;
        shot_r.parity <= !parity_r;
        shot_r.bank   <= next_bank_r;
        shot_r.ctx    <= i_ctx_cur;
        shot_r.first  <= 1'b1;
        acq_bank_r    <= next_bank_r;
      end else if (shot_go) begin
        shot_r.live   <= 1'b1;
        shot_r.zoom   <= 1'b0;
        shot_r.parity <= !parity_r;
        shot_r.bank   <= col_bank_r;
        shot_r.ctx    <= col_ctx_r;
        shot_r.first  <= 1'b0;
      end else if (marker_go) begin
        shot_r.live   <= 1'b0;
        shot_r.zoom   <= 1'b0;
        shot_r.parity <= !parity_r;
        shot_r.bank   <= !col_bank_r;
        shot_r.ctx    <= col_ctx_r;
        shot_r.first  <= 1'b0;
      end

      // After the last shot the acquisition bank moves off the last column's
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

      // an abort in the cycle before col_done drops the finished column too
      col_done_r <= done_pend_r;
      if (done_pend_r) begin
        col_info_r      <= done_info_r;
        col_info_r.drop <= done_info_r.drop || i_abort;
      end

      if (idle_count && idle_r != '1) begin
        idle_r <= idle_r + 1'b1;
      end

      overrun_r <= hold_bank && !hold_seen_r;
      stopped_r <= end_go;
    end
  end

  assign o_col_boundary = (launch_r == LAUNCH_STROBE);
  assign o_laser_trig   = trig_r;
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

  // ==========================================================================
  // Assertions
  // ==========================================================================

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

  a_trig_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_laser_trig && trig_seen_r |-> since_trig_r >= GAP_W'(MIN_SHOT_CYC));
  a_marker_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_shot_start && !o_shot.live |-> since_trig_r >= GAP_W'(MIN_SHOT_CYC));
  a_trig_is_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_laser_trig == (o_shot_start && o_shot.live));
  a_boundary_trig :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_col_boundary && !i_abort ##1 !i_abort |=> o_laser_trig && o_shot.first);
  a_column_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_laser_trig |-> $stable(o_column));
  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {first_go, shot_go, marker_go}
  ));
  a_boundary_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) strobe_go |-> i_bank_clear[next_bank_r]);
  a_shots_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_active_r |-> shot_count_r <= col_shots_r);
  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r inside {SEQ_INIT, SEQ_IDLE, SEQ_RUN, SEQ_STOPPING, SEQ_ABORTING});
  a_no_trig_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == SEQ_IDLE || state_r == SEQ_INIT) |-> !fire && !marker_go);
`endif

endmodule

// ============================================================================
// bk_peak_echo.sv : echo values, zoom plan and items of one job
// ============================================================================

module bk_peak_echo
  import bk_pkg::*;
  import bk_peak_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // finished list of a job
    input logic                      i_load,
    input pk_echo_t [    ECHOES-1:0] i_list,
    input logic     [ECHO_CNT_W-1:0] i_count,
    input pk_job_t                   i_job,

    output logic o_busy,

    output zplan_t [1:0][NUM_CH-1:0] o_plan,

    // items to the range estimator
    output logic     o_item_valid,
    input  logic     i_item_ready,
    output pk_item_t o_item
);

  // ==========================================================================
  // Widths and states
  // ==========================================================================

  // The largest trial is 255^2 Q, below 2^65, and R is clamped below 2^66.
  localparam int CONF_W = R_W + 1;
  localparam int PROD_W = SHOTS_W + FPOS_W;

  localparam int STEP_SHIFT = 14;  // Q 2^(2i) for bit 7
  localparam int SCALE_SHIFT = 11;
  localparam logic [15:0] INTENSITY_MAX = 16'hFFFF;

  localparam int DIVIDERS = 2;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_RANK   = 4'd1,
    ST_SORT   = 4'd2,
    ST_OFFSET = 4'd3,
    ST_PLAN   = 4'd4,
    ST_SETUP  = 4'd5,
    ST_SEARCH = 4'd6,
    ST_EMIT   = 4'd7,
    ST_FINISH = 4'd8
  } state_e;

  state_e                    state_r;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  pk_echo_t [    ECHOES-1:0] list_r;
  logic     [ECHO_CNT_W-1:0] count_r;
  pk_job_t                   job_r;
  logic                      coarse;
  logic                      zoom;

  assign coarse = (job_r.job.kind == JOB_COARSE);
  assign zoom   = (job_r.job.kind == JOB_ZOOM);

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_load) begin
      list_r <= i_list;
      job_r  <= i_job;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else if ((state_r == ST_IDLE) && i_load) begin
      count_r <= i_count;
    end
  end

  // ==========================================================================
  // Order by bin
  // ==========================================================================

  logic     [ECHOES-1:0][SEL_W-1:0] rank_nxt;
  logic     [ECHOES-1:0][SEL_W-1:0] rank_r;
  pk_echo_t [ECHOES-1:0]            sorted_nxt;
  pk_echo_t [ECHOES-1:0]            sorted_r;
  logic     [ECHOES-1:0]            used;

  always_comb begin
    for (int k = 0; k < ECHOES; k++) begin
      used[k]     = (k < int'(count_r));
      rank_nxt[k] = '0;
      for (int j = 0; j < ECHOES; j++) begin
        if ((j != k) && (j < int'(count_r)) && (list_r[j].bin < list_r[k].bin)) begin
          rank_nxt[k] = rank_nxt[k] + 1'b1;
        end
      end
    end

    sorted_nxt = list_r;
    for (int slot = 0; slot < ECHOES; slot++) begin
      for (int k = 0; k < ECHOES; k++) begin
        if (used[k] && (int'(rank_r[k]) == slot)) begin
          sorted_nxt[slot] = list_r[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_RANK) begin
      rank_r <= rank_nxt;
    end
    if (state_r == ST_SORT) begin
      sorted_r <= sorted_nxt;
    end
  end

  // ==========================================================================
  // Sub-bin offsets of the coarse echoes
  // ==========================================================================

  // Two dividers take echoes 0 and 1, then 2 and 3 when there is a third.
  // Unused slots divide 0 by 2, so that stale list entries never reach a
  // divider with q = 0.
  logic                               offset_go_r;
  logic                               offset_round_r;
  logic                               offset_last;
  logic [DIVIDERS-1:0]                div_busy;
  logic [DIVIDERS-1:0]                div_done;
  logic [DIVIDERS-1:0][DIV_QUO_W-1:0] div_quo;
  logic [DIVIDERS-1:0][DIV_NUM_W-1:0] div_num;
  logic [DIVIDERS-1:0][DIV_DEN_W-1:0] div_den;
  logic [DIVIDERS-1:0]                div_negative;
  logic [DIVIDERS-1:0][ OFFSET_W-1:0] offset_nxt;
  logic [  ECHOES-1:0][ OFFSET_W-1:0] offset_r;

  assign offset_last = div_done[0] && (offset_round_r || !used[2]);

  always_comb begin
    for (int k = 0; k < DIVIDERS; k++) begin
      logic signed [INTERP_P_W-1:0] slot_p;
      logic        [INTERP_Q_W-1:0] slot_q;
      logic        [    PMAG_W-1:0] p_mag;
      slot_p          = sorted_r[{offset_round_r, k[0]}].p;
      slot_q          = sorted_r[{offset_round_r, k[0]}].q;
      p_mag           = slot_p[INTERP_P_W-1] ? unsigned'(-slot_p) : unsigned'(slot_p);
      div_negative[k] = slot_p[INTERP_P_W-1];
      if (used[{offset_round_r, k[0]}]) begin
        div_num[k] = (DIV_NUM_W'(p_mag) << GAIN_COARSE_LOG) + DIV_NUM_W'(slot_q);
        div_den[k] = {slot_q, 1'b0};
      end else begin
        div_num[k] = '0;
        div_den[k] = DIV_DEN_W'(2);
      end

      // u = floor((2 G |p| + q) / (2 q)), negated for p < 0
      offset_nxt[k] = div_negative[k] ? -OFFSET_W'(div_quo[k]) : OFFSET_W'(div_quo[k]);
    end
  end

  for (genvar k = 0; k < DIVIDERS; k++) begin : g_div
    bk_div #(
        .NUM_W(DIV_NUM_W),
        .DEN_W(DIV_DEN_W),
        .QUO_W(DIV_QUO_W)
    ) u_div (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_start(offset_go_r),
        .i_num  (div_num[k]),
        .i_den  (div_den[k]),
        .o_busy (div_busy[k]),
        .o_done (div_done[k]),
        .o_quo  (div_quo[k])
    );
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_OFFSET) && div_done[0]) begin
      for (int k = 0; k < DIVIDERS; k++) begin
        offset_r[{offset_round_r, k[0]}] <= offset_nxt[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_go_r    <= 1'b0;
      offset_round_r <= 1'b0;
    end else begin
      offset_go_r <= 1'b0;
      if ((state_r == ST_SORT) && coarse) begin
        offset_go_r    <= 1'b1;
        offset_round_r <= 1'b0;
      end else if ((state_r == ST_OFFSET) && div_done[0] && !offset_last) begin
        offset_go_r    <= 1'b1;
        offset_round_r <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Zoom planner
  // ==========================================================================

  logic                          plan_start;
  logic                          plan_done;
  logic [ECHOES-1:0]             zoomed;
  logic [ECHOES-1:0][RBIN_W-1:0] sorted_bin;
  logic [ECHOES-1:0][FPOS_W-1:0] sorted_f;

  assign plan_start = (state_r == ST_OFFSET) && offset_last;

  always_comb begin
    for (int k = 0; k < ECHOES; k++) begin
      sorted_bin[k] = sorted_r[k].bin;
      sorted_f[k]   = sorted_r[k].f;
    end
  end

  bk_peak_plan #(
      .NUM_CH(NUM_CH)
  ) u_plan (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (plan_start),
      .i_bank  (job_r.job.bank),
      .i_ch    (job_r.job.ch),
      .i_r_lim (job_r.r_lim),
      .i_used  (used),
      .i_bin   (sorted_bin),
      .i_f     (sorted_f),
      .i_u     (offset_r),
      .o_done  (plan_done),
      .o_zoomed(zoomed),
      .o_plan  (o_plan)
  );

  // ==========================================================================
  // Selected echo
  // ==========================================================================

  // Echoes still to be written, in bin order. A coarse job leaves out the
  // zoomed ones.
  logic     [ECHOES-1:0] pending_r;
  logic     [ECHOES-1:0] wanted;
  logic     [ SEL_W-1:0] first_pending;
  pk_echo_t              pick;

  assign wanted = coarse ? (used & ~zoomed) : used;

  always_comb begin
    first_pending = '0;
    for (int k = ECHOES - 1; k >= 0; k--) begin
      if (pending_r[k]) begin
        first_pending = SEL_W'(k);
      end
    end
  end

  assign pick = sorted_r[first_pending];

  logic        [    RBIN_W-1:0] cur_bin_r;
  logic        [       R_W-1:0] cur_r_r;
  logic signed [INTERP_P_W-1:0] cur_p_r;
  logic        [INTERP_Q_W-1:0] cur_q_r;
  logic                         cur_sat_r;
  logic        [  CAND_F_W-1:0] cur_f_r;
  logic        [    PROD_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SETUP) begin
      cur_bin_r <= pick.bin;
      cur_r_r   <= pick.r;
      cur_p_r   <= pick.p;
      cur_q_r   <= pick.q;
      cur_sat_r <= pick.sat;
      cur_f_r   <= pick.f;
      product_r <= PROD_W'(job_r.shots) * PROD_W'(pick.f);
    end
  end

  // ==========================================================================
  // Confidence search
  // ==========================================================================

  // Bit i of c is tried with (c + 2^i)^2 Q = S + U + A, where S = c^2 Q,
  // U = c Q 2^(i+1) and A = Q 2^(2i) with Q = S2 b L. S, U and A are
  // updated by shifts and adds only, so the search needs no multiplier.
  logic [CONF_W-1:0] sum_r;
  logic [CONF_W-1:0] cross_r;
  logic [CONF_W-1:0] step_r;
  logic [       7:0] conf_r;
  logic [       2:0] bit_r;
  logic [CONF_W-1:0] trial;
  logic [  CONF_W:0] margin;
  logic              take_bit;

  assign trial = sum_r + cross_r + step_r;

  // The compare is one four-operand sum beside the trial sum, rather than an
  // adder followed by a comparator, to keep the step inside one cycle.
  assign margin   = (CONF_W + 1)'(cur_r_r) - (CONF_W + 1)'(sum_r) - (CONF_W + 1)'(cross_r)
      - (CONF_W + 1)'(step_r);
  assign take_bit = !margin[CONF_W];

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SETUP) begin
      sum_r   <= '0;
      cross_r <= '0;
      step_r  <= CONF_W'(pick.scale) << STEP_SHIFT;
      conf_r  <= '0;
      bit_r   <= 3'd7;
    end else if (state_r == ST_SEARCH) begin
      if (take_bit) begin
        sum_r         <= trial;
        cross_r       <= (cross_r >> 1) + step_r;
        conf_r[bit_r] <= 1'b1;
      end else begin
        cross_r <= cross_r >> 1;
      end
      step_r <= step_r >> 2;
      bit_r  <= bit_r - 3'd1;
    end
  end

  // ==========================================================================
  // Items
  // ==========================================================================

  logic     [PROD_W-1:0] scaled;
  logic     [      15:0] intensity;
  logic     [ WIN_W-1:0] cur_win;
  logic     [ZPOS_W-1:0] zoom_pos;
  pk_item_t              cand_item;
  pk_item_t              end_item;
  logic                  out_free;
  logic                  job_double_talk;

  assign scaled          = product_r >> SCALE_SHIFT;
  assign intensity       = (scaled > PROD_W'(INTENSITY_MAX)) ? INTENSITY_MAX : scaled[15:0];
  assign cur_win         = cur_bin_r[DBIN_W+:WIN_W];
  assign zoom_pos        = job_r.starts[cur_win] + ZPOS_W'(cur_bin_r[DBIN_W-1:0]);
  assign job_double_talk = coarse && !job_r.job.drop && job_r.double_talk;

  always_comb begin
    cand_item                 = '0;
    cand_item.kind            = ITEM_CAND;
    cand_item.job             = job_r.job;
    cand_item.double_talk     = job_double_talk;
    cand_item.cand.zoom       = zoom;
    cand_item.cand.pos        = zoom ? zoom_pos : ZPOS_W'(cur_bin_r);
    cand_item.cand.f          = cur_f_r;
    cand_item.cand.p          = cur_p_r;
    cand_item.cand.q          = cur_q_r;
    cand_item.cand.intensity  = intensity;
    cand_item.cand.confidence = conf_r;
    cand_item.cand.sat        = cur_sat_r;

    end_item                  = '0;
    end_item.kind             = ITEM_JOB_END;
    end_item.job              = job_r.job;
    end_item.double_talk      = job_double_talk;
  end

  logic     item_valid_r;
  pk_item_t item_r;

  assign out_free = !item_valid_r || i_item_ready;

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      pending_r    <= '0;
      item_valid_r <= 1'b0;
    end else begin
      if (i_item_ready) begin
        item_valid_r <= 1'b0;
      end
      case (state_r)
        ST_IDLE: begin
          if (i_load) begin
            state_r <= ST_RANK;
          end
        end
        ST_RANK: begin
          state_r <= ST_SORT;
        end
        ST_SORT: begin
          pending_r <= wanted;
          if (coarse) begin
            state_r <= ST_OFFSET;
          end else if (zoom && (wanted != '0)) begin
            state_r <= ST_SETUP;
          end else begin
            state_r <= ST_FINISH;
          end
        end
        ST_OFFSET: begin
          if (offset_last) begin
            state_r <= ST_PLAN;
          end
        end
        ST_PLAN: begin
          if (plan_done) begin
            pending_r <= wanted;
            state_r   <= (wanted != '0) ? ST_SETUP : ST_FINISH;
          end
        end
        ST_SETUP: begin
          pending_r[first_pending] <= 1'b0;
          state_r                  <= ST_SEARCH;
        end
        ST_SEARCH: begin
          if (bit_r == 3'd0) begin
            state_r <= ST_EMIT;
          end
        end
        ST_EMIT: begin
          if (out_free) begin
            item_valid_r <= 1'b1;
            state_r      <= (pending_r != '0) ? ST_SETUP : ST_FINISH;
          end
        end
        ST_FINISH: begin
          if (!(coarse || zoom)) begin
            state_r <= ST_IDLE;
          end else if (out_free) begin
            item_valid_r <= 1'b1;
            state_r      <= ST_IDLE;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_EMIT) && out_free) begin
      item_r <= cand_item;
    end else if ((state_r == ST_FINISH) && out_free) begin
      item_r <= end_item;
    end
  end

  assign o_busy       = (state_r != ST_IDLE);
  assign o_item_valid = item_valid_r;
  assign o_item       = item_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic       cands_r;
  job_t       open_job_r;
  logic [2:0] cand_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cands_r      <= 1'b0;
      cand_count_r <= '0;
    end else if (o_item_valid && i_item_ready) begin
      cands_r      <= (o_item.kind == ITEM_CAND);
      open_job_r   <= o_item.job;
      cand_count_r <= (o_item.kind == ITEM_CAND) ? cand_count_r + 3'd1 : 3'd0;
    end
  end

  a_divider_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) offset_go_r |-> (div_busy == '0));

  a_offset_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_OFFSET) && div_done[0] |-> (div_quo[0] <= DIV_QUO_W'(128))
        && (div_quo[1] <= DIV_QUO_W'(128)) && (div_done[1]));

  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (state_r == ST_IDLE));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_count <= ECHO_LIMIT));

  a_item_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && !i_item_ready) |=> (o_item_valid && $stable(
      o_item
  )));

  // candidates of one job, then its end item
  a_item_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && cands_r) |-> (o_item.job == open_job_r));

  a_item_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && (o_item.kind == ITEM_CAND)) |-> (cand_count_r < 3'(ECHOES)));

  a_no_cand_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && (o_item.kind == ITEM_CAND)) |-> !o_item.job.drop);

  a_interp_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && (o_item.kind == ITEM_CAND)) |->
        ((o_item.cand.q != '0) && ((o_item.cand.p < 0 ? -(INTERP_Q_W+1)'(o_item.cand.p)
          : (INTERP_Q_W+1)'(o_item.cand.p)) <= (INTERP_Q_W+1)'(o_item.cand.q))));
`endif

endmodule

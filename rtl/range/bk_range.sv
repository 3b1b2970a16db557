// ============================================================================
// bk_range.sv : range estimator, interpolation, echo lists and records
// ============================================================================

module bk_range
  import bk_pkg::*;
  import bk_range_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input range_ctx_t  [NUM_CTX-1:0]             i_ctx,
    input range_chan_t [NUM_CTX-1:0][NUM_CH-1:0] i_chan_ctx,

    // items from the peak detector
    input  logic     i_item_valid,
    output logic     o_item_ready,
    input  pk_item_t i_item,

    // reference window sums, one per period with a zoom column
    input logic      i_t0_valid,
    input t0_stats_t i_t0,

    // records, never stalled
    output logic             o_rec_valid,
    output rec_kind_e        o_rec_kind,
    output logic      [63:0] o_rec_data,
    output logic             o_per_done
);

  localparam int CHAN_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int LIST_ADDR_W = 1 + CHAN_W + SLOT_W;
  localparam int LIST_DEPTH = 1 << LIST_ADDR_W;
  localparam int LIST_W = $bits(list_entry_t);
  localparam int DIVIDERS = 2;

  // ==========================================================================
  // Item intake
  // ==========================================================================

  logic                item_cand;
  logic                item_end;
  logic                accept_cand;
  logic                accept_end;
  logic                end_ok;
  logic                stage_empty;
  logic [DIVIDERS-1:0] div_free;
  logic                issue_r;

  assign item_cand = (i_item.kind == ITEM_CAND);
  assign item_end = (i_item.kind == ITEM_JOB_END);
  assign stage_empty = &div_free;

  // A job end waits until every echo of its job has left the dividers, so
  // the collector sees the items in stream order.
  assign o_item_ready = i_rst_n && (item_cand ? div_free[issue_r] : (item_end && stage_empty && end_ok));
  assign accept_cand = i_item_valid && o_item_ready && item_cand;
  assign accept_end = i_item_valid && o_item_ready && item_end;

  // ==========================================================================
  // Interpolation dividers
  // ==========================================================================

  logic     [   PMAG_W-1:0]                p_mag;
  logic     [DIV_NUM_W-1:0]                div_num;
  logic     [DIV_DEN_W-1:0]                div_den;
  logic     [ DIVIDERS-1:0]                div_start;
  logic     [ DIVIDERS-1:0]                div_busy;
  logic     [ DIVIDERS-1:0]                div_done;
  logic     [ DIVIDERS-1:0][DIV_QUO_W-1:0] div_quo;
  pending_t [ DIVIDERS-1:0]                pending_r;
  logic     [ DIVIDERS-1:0]                result_valid_r;
  logic     [ DIVIDERS-1:0][DIV_QUO_W-1:0] result_quo_r;
  logic                                    take_r;
  logic                                    take;
  logic                                    cand_zoom;
  logic     [    KEY_W-1:0]                cand_centre;
  logic     [    KEY_W-1:0]                cand_key;

  // u = floor((2 G |p| + q) / (2 q)), G = 16 for zoom and 128 for coarse
  assign cand_zoom = (i_item.job.kind == JOB_ZOOM);
  assign p_mag = i_item.cand.p[INTERP_P_W-1] ? unsigned'(-i_item.cand.p) : unsigned'(i_item.cand.p);
  assign div_num   = cand_zoom ? (DIV_NUM_W'(p_mag) << G_ZOOM_LOG) + DIV_NUM_W'(i_item.cand.q)
                               : (DIV_NUM_W'(p_mag) << G_COARSE_LOG) + DIV_NUM_W'(i_item.cand.q);
  assign div_den = {i_item.cand.q, 1'b0};

  // bin centre from the trigger, with HIST_START of the job's context
  assign cand_centre = cand_zoom ? {i_item.cand.pos, 5'(ZOOM_CENTRE)}
                                 : {i_item.cand.pos[CBIN_W-1:0], 8'(COARSE_CENTRE)};
  assign cand_key = KEY_W'({i_ctx[i_item.job.ctx].hist_start, 4'd0}) + KEY_W'(PRE_TIME) + cand_centre;

  for (genvar k = 0; k < DIVIDERS; k++) begin : g_div
    assign div_start[k] = accept_cand && (issue_r == k[0]);
    assign div_free[k]  = !div_busy[k] && !div_done[k] && !result_valid_r[k];

    bk_div #(
        .NUM_W(DIV_NUM_W),
        .DEN_W(DIV_DEN_W),
        .QUO_W(DIV_QUO_W)
    ) u_div (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_start(div_start[k]),
        .i_num  (div_num),
        .i_den  (div_den),
        .o_busy (div_busy[k]),
        .o_done (div_done[k]),
        .o_quo  (div_quo[k])
    );

    always_ff @(posedge i_clk) begin
      if (div_start[k]) begin
        pending_r[k].zoom       <= cand_zoom;
        pending_r[k].bank       <= i_item.job.bank;
        pending_r[k].ch         <= i_item.job.ch;
        pending_r[k].negative   <= i_item.cand.p[INTERP_P_W-1];
        pending_r[k].key        <= cand_key;
        pending_r[k].f          <= i_item.cand.f;
        pending_r[k].intensity  <= i_item.cand.intensity;
        pending_r[k].confidence <= i_item.cand.confidence;
        pending_r[k].sat        <= i_item.cand.sat;
      end
      if (div_done[k]) begin
        result_quo_r[k] <= div_quo[k];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        result_valid_r[k] <= 1'b0;
      end else if (div_done[k]) begin
        result_valid_r[k] <= 1'b1;
      end else if (take && (take_r == k[0])) begin
        result_valid_r[k] <= 1'b0;
      end
    end
  end

  // Both dividers take the same number of cycles and are started in turn,
  // so results come back in the order of the items.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= 1'b0;
      take_r  <= 1'b0;
    end else begin
      if (accept_cand) begin
        issue_r <= !issue_r;
      end
      if (take) begin
        take_r <= !take_r;
      end
    end
  end

  // ==========================================================================
  // Collector
  // ==========================================================================

  pending_t                                              result;
  logic                                                  result_coarse;
  logic                                                  list_read;
  logic        [LIST_ADDR_W-1:0]                         read_addr;
  logic        [     FILL_W-1:0]                         fill_r;
  echo_t       [     ECHOES-1:0]                         zoom_r;
  logic        [            1:0][NUM_CH-1:0][FILL_W-1:0] list_count_r;
  logic        [            1:0][NUM_CH-1:0]             double_talk_r;
  logic                                                  emit_idle;
  logic                                                  emit_quiet;
  logic                                                  emit_load;
  logic                                                  end_zoom;
  logic                                                  end_other_last;
  logic                                                  list_write;
  logic                                                  per_done_r;
  list_entry_t                                           entry;

  assign result           = pending_r[take_r];
  assign result_coarse    = !result.zoom;

  // interpolated echo
  assign entry.key        = result.key;
  assign entry.u          = sub_bin(result.negative, result_quo_r[take_r]);
  assign entry.f          = result.f;
  assign entry.intensity  = result.intensity;
  assign entry.confidence = result.confidence;
  assign entry.sat        = result.sat;

  // The echo list port serves the emitter's reads first, and a coarse echo
  // waits for it.
  assign take             = result_valid_r[take_r] && !(result_coarse && list_read);
  assign list_write       = take && result_coarse && (fill_r < FILL_W'(ECHOES));

  // A zoom job end needs a free emitter. The end of the period's last other
  // job also waits until every record before it has left, so the period is
  // closed only after its records.
  assign end_zoom         = (i_item.job.kind == JOB_ZOOM);
  assign end_other_last   = !end_zoom && i_item.job.per_last;
  assign end_ok           = end_zoom ? emit_idle : (!end_other_last || emit_quiet);
  assign emit_load        = accept_end && end_zoom;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_r        <= '0;
      list_count_r  <= '0;
      double_talk_r <= '0;
      per_done_r    <= 1'b0;
    end else begin
      per_done_r <= accept_end && end_other_last;
      if (accept_end) begin
        fill_r <= '0;
      end else if (take && (fill_r < FILL_W'(ECHOES))) begin
        fill_r <= fill_r + 1'b1;
      end

      // a dropped coarse job leaves an empty list
      if (accept_end && (i_item.job.kind == JOB_COARSE)) begin
        list_count_r[i_item.job.bank][i_item.job.ch[CHAN_W-1:0]]  <= i_item.job.drop ? '0 : fill_r;
        double_talk_r[i_item.job.bank][i_item.job.ch[CHAN_W-1:0]] <= i_item.double_talk;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && result.zoom && (fill_r < FILL_W'(ECHOES))) begin
      zoom_r[SLOT_W'(fill_r)] <= to_echo(entry, 1'b1, 1'b1);
    end
    if (!i_rst_n || accept_end) begin
      for (int e = 0; e < ECHOES; e++) begin
        zoom_r[e].valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Echo lists
  // ==========================================================================

  list_entry_t                   list_rdata;
  logic        [LIST_ADDR_W-1:0] list_addr;
  logic                          list_en;

  assign list_en   = list_read || list_write;
  assign list_addr = list_read ? read_addr : {result.bank, result.ch[CHAN_W-1:0], SLOT_W'(fill_r)};

  bk_ram_1p #(
      .DEPTH(LIST_DEPTH),
      .WIDTH(LIST_W)
  ) u_list (
      .i_clk  (i_clk),
      .i_en   (list_en),
      .i_we   (list_write),
      .i_addr (list_addr),
      .i_wdata(entry),
      .o_rdata(list_rdata)
  );

  // ==========================================================================
  // Reference time queue
  // ==========================================================================

  // Slot 0 is the head. Its division starts as soon as it is at the head,
  // well before the first record of its column needs it.
  localparam int T0_DEPTH = 2;

  t0_stats_t [T0_DEPTH-1:0] t0_q_r;
  logic      [T0_DEPTH-1:0] t0_full_r;
  logic                     t0_ready_r;
  logic                     t0_started_r;
  logic      [T0_QUO_W-1:0] t0_frac_r;
  logic                     t0_pop;
  logic                     t0_zero;
  logic                     t0_div_start;
  logic                     t0_div_busy;
  logic                     t0_div_done;
  logic      [T0_QUO_W-1:0] t0_div_quo;
  logic      [T0_NUM_W-1:0] t0_num;
  logic      [T0_DEN_W-1:0] t0_den;

  assign t0_zero      = t0_q_r[0].no_ref || (t0_q_r[0].sum == '0);
  assign t0_num       = (T0_NUM_W'(t0_q_r[0].moment) << 5) + T0_NUM_W'(t0_q_r[0].sum);
  assign t0_den       = {t0_q_r[0].sum, 1'b0};
  assign t0_div_start = t0_full_r[0] && !t0_zero && !t0_started_r && !t0_div_busy;

  bk_div #(
      .NUM_W(T0_NUM_W),
      .DEN_W(T0_DEN_W),
      .QUO_W(T0_QUO_W)
  ) u_t0_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(t0_div_start),
      .i_num  (t0_num),
      .i_den  (t0_den),
      .o_busy (t0_div_busy),
      .o_done (t0_div_done),
      .o_quo  (t0_div_quo)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t0_full_r    <= '0;
      t0_ready_r   <= 1'b0;
      t0_started_r <= 1'b0;
    end else begin
      if (t0_pop) begin
        t0_full_r    <= {1'b0, t0_full_r[1]} | (i_t0_valid ? {t0_full_r[1], !t0_full_r[1]} : '0);
        t0_ready_r   <= 1'b0;
        t0_started_r <= 1'b0;
      end else begin
        if (i_t0_valid) begin
          t0_full_r <= {t0_full_r[0], 1'b1};
        end
        // A dropped column can pop its entry in mid-division, so only a
        // division started for the present head makes it ready.
        if (t0_full_r[0] && t0_zero) begin
          t0_ready_r <= 1'b1;
        end else if (t0_div_done && t0_started_r) begin
          t0_ready_r <= 1'b1;
        end
        if (t0_div_start) begin
          t0_started_r <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (t0_pop) begin
      t0_q_r[0] <= t0_full_r[1] ? t0_q_r[1] : i_t0;
      t0_q_r[1] <= i_t0;
    end else if (i_t0_valid) begin
      if (!t0_full_r[0]) begin
        t0_q_r[0] <= i_t0;
      end else begin
        t0_q_r[1] <= i_t0;
      end
    end
    if (t0_div_done) begin
      t0_frac_r <= t0_div_quo;
    end
  end

  // ==========================================================================
  // Emitter
  // ==========================================================================

  logic emit_per_done;

  bk_range_emit #(
      .LIST_ADDR_W(LIST_ADDR_W),
      .CHAN_W     (CHAN_W)
  ) u_emit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (i_ctx),
      .i_load       (emit_load),
      .i_job        (i_item.job),
      .i_zoom       (zoom_r),
      .i_list_count (list_count_r[i_item.job.bank][i_item.job.ch[CHAN_W-1:0]]),
      .i_double_talk(double_talk_r[i_item.job.bank][i_item.job.ch[CHAN_W-1:0]]),
      .i_offset     (i_chan_ctx[i_item.job.ctx][i_item.job.ch[CHAN_W-1:0]].offset),
      .o_idle       (emit_idle),
      .o_quiet      (emit_quiet),
      .o_list_read  (list_read),
      .o_list_addr  (read_addr),
      .i_list_data  (list_rdata),
      .i_t0_ready   (t0_ready_r),
      .i_t0_zero    (t0_zero),
      .i_t0_start   (t0_q_r[0].start),
      .i_t0_frac    (t0_frac_r),
      .o_t0_pop     (t0_pop),
      .o_rec_valid  (o_rec_valid),
      .o_rec_kind   (o_rec_kind),
      .o_rec_data   (o_rec_data),
      .o_per_done   (emit_per_done)
  );

  assign o_per_done = emit_per_done || per_done_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // item order within a job and a period
  logic            in_job_r;
  job_t            job_r;
  logic            seen_coarse_r;
  logic [FILL_W:0] items_r;
  logic            col_open_r;
  logic [     7:0] col_echoes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_job_r      <= 1'b0;
      seen_coarse_r <= 1'b0;
      items_r       <= '0;
    end else if (i_item_valid && o_item_ready) begin
      in_job_r <= item_cand;
      job_r    <= i_item.job;
      items_r  <= item_cand ? items_r + 1'b1 : '0;
      if (item_end && i_item.job.per_last) begin
        seen_coarse_r <= 1'b0;
      end else if (i_item.job.kind == JOB_COARSE) begin
        seen_coarse_r <= 1'b1;
      end
    end
  end

  a_item_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_item_valid |-> (item_cand || item_end));

  a_item_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && !o_item_ready |=> i_item_valid && $stable(
      i_item
  ));

  a_same_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && in_job_r |-> (i_item.job == job_r));

  a_four_items :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && item_cand |-> (items_r < (FILL_W + 1)'(ECHOES)));

  a_zoom_before_coarse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && (i_item.job.kind == JOB_ZOOM) |-> !seen_coarse_r);

  a_cand_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && item_cand |-> (i_item.cand.zoom == cand_zoom) && (i_item.job.kind != JOB_REF));

  a_cand_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && item_cand |-> (i_item.cand.q != '0) && (DIV_DEN_W'(p_mag) <= DIV_DEN_W'(i_item.cand.q)));

  a_cand_pos :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid && item_cand
      |-> (int'(i_item.cand.pos) <= (cand_zoom ? ZOOM_POS_MAX : RANGE_BINS - 1)));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_item_valid |-> (int'(i_item.job.ch) < NUM_CH));

  // reference time queue
  a_t0_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_t0_valid |-> (!t0_full_r[1] || t0_pop));

  a_t0_pop_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) t0_pop |-> t0_full_r[0]);

  a_t0_moment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_t0_valid |-> (i_t0.moment <= 24'(i_t0.sum) * 24'd63));

  a_t0_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      emit_load && i_item.job.col_first && !i_item.job.drop && t0_full_r[0]
      |-> (i_item.job.no_ref == t0_q_r[0].no_ref));

  // dividers return in issue order
  a_result_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(div_done[0] && div_done[1]));

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(emit_per_done && per_done_r));

  // record protocol
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_open_r   <= 1'b0;
      col_echoes_r <= '0;
    end else if (o_rec_valid) begin
      col_open_r   <= (o_rec_kind == REC_START) || ((o_rec_kind == REC_ECHO) && col_open_r);
      col_echoes_r <= (o_rec_kind == REC_ECHO) ? col_echoes_r + 1'b1 : '0;
    end
  end

  a_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && (o_rec_kind == REC_START) |-> !col_open_r);

  a_inside_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && (o_rec_kind != REC_START) |-> col_open_r);

  a_echo_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && (o_rec_kind == REC_ECHO) |-> (col_echoes_r < 8'(REC_BEATS_MAX - 1)));
`endif

endmodule

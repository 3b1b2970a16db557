// ============================================================================
// bk_range_emit.sv : echo selection, range and records of a zoom job
// ============================================================================

module bk_range_emit
  import bk_pkg::*;
  import bk_range_pkg::*;
#(
    parameter int LIST_ADDR_W = 8,
    parameter int CHAN_W      = 5
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input range_ctx_t [NUM_CTX-1:0] i_ctx,

    // zoom job from the collector
    input  logic                     i_load,
    input  job_t                     i_job,
    input  echo_t       [ECHOES-1:0] i_zoom,
    input  logic        [FILL_W-1:0] i_list_count,
    input  logic                     i_double_talk,
    input  logic signed [      15:0] i_offset,
    output logic                     o_idle,
    output logic                     o_quiet,

    // echo list read port
    output logic                          o_list_read,
    output logic        [LIST_ADDR_W-1:0] o_list_addr,
    input  list_entry_t                   i_list_data,

    // head of the reference time queue
    input  logic                i_t0_ready,
    input  logic                i_t0_zero,
    input  logic [REF_ZS_W-1:0] i_t0_start,
    input  logic [T0_QUO_W-1:0] i_t0_frac,
    output logic                o_t0_pop,

    // records, never stalled
    output logic             o_rec_valid,
    output rec_kind_e        o_rec_kind,
    output logic      [63:0] o_rec_data,
    output logic             o_per_done
);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_READ  = 3'd1,
    ST_T0    = 3'd2,
    ST_BASE  = 3'd3,
    ST_RANK  = 3'd4,
    ST_ORDER = 3'd5,
    ST_EMIT  = 3'd6
  } state_e;

  typedef enum logic [2:0] {
    SLOT_NONE     = 3'd0,
    SLOT_START    = 3'd1,
    SLOT_ECHO     = 3'd2,
    SLOT_END      = 3'd3,
    SLOT_END_DROP = 3'd4
  } slot_e;

  localparam int STEP_W = 3;
  localparam int READS = ECHOES;

  state_e                   state_r;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  job_t                     job_r;
  echo_t       [ CANDS-1:0] cand_r;
  logic        [FILL_W-1:0] list_count_r;
  logic                     double_talk_r;
  logic signed [      15:0] offset_r;
  logic        [STEP_W-1:0] read_step_r;
  logic        [  T0_W-1:0] t0_col_r;
  logic signed [ SUM_W-1:0] base_r;

  logic                     list_valid;
  logic        [SLOT_W-1:0] list_slot;

  assign list_slot  = SLOT_W'(read_step_r - 1'b1);
  assign list_valid = FILL_W'(list_slot) < list_count_r;

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_load) begin
      job_r              <= i_job;
      cand_r[ECHOES-1:0] <= i_zoom;
      list_count_r       <= i_list_count;
      double_talk_r      <= i_double_talk;
      offset_r           <= i_offset;
    end else if ((state_r == ST_READ) && (read_step_r != '0)) begin
      cand_r[ECHOES+int'(list_slot)] <= to_echo(i_list_data, list_valid, 1'b0);
    end
  end

  // ==========================================================================
  // Echo list read
  // ==========================================================================

  // Every slot is read so the step count does not depend on the list.
  assign o_list_read = (state_r == ST_READ) && (read_step_r < STEP_W'(READS));
  assign o_list_addr = {job_r.bank, job_r.ch[CHAN_W-1:0], SLOT_W'(read_step_r)};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_step_r <= '0;
    end else if (state_r == ST_IDLE) begin
      read_step_r <= '0;
    end else if (state_r == ST_READ) begin
      read_step_r <= read_step_r + 1'b1;
    end
  end

  // ==========================================================================
  // Reference time and range base
  // ==========================================================================

  logic            t0_needed;
  logic            t0_wait;
  logic [T0_W-1:0] t0_coarse;
  logic [T0_W-1:0] t0_value;

  // Only the first job of a kept column takes the queue head, and later jobs
  // of the column reuse it.
  assign t0_needed = job_r.col_first && !job_r.drop;
  assign t0_wait   = t0_needed && !i_t0_ready;
  assign t0_coarse = T0_W'({i_ctx[job_r.ctx].ref_start, 4'd0}) + T0_W'({i_t0_start, 4'd0});
  assign t0_value  = i_t0_zero ? '0 : t0_coarse + T0_W'(i_t0_frac);

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_T0) && t0_needed && i_t0_ready) begin
      t0_col_r <= t0_value;
    end
    if (state_r == ST_BASE) begin
      base_r <= -SUM_W'(t0_col_r) - SUM_W'(offset_r);
    end
  end

  // ==========================================================================
  // Repeated zoom peaks
  // ==========================================================================

  // A zoom peak within NEAR of a listed echo's bin centre is the same target
  // seen from the coarse pass and is not reported. The list is complete in
  // every cycle of ST_T0.
  logic        [ECHOES-1:0] repeat_peak;
  logic        [ECHOES-1:0] repeat_r;
  logic signed [   KEY_W:0] key_gap;

  always_comb begin
    repeat_peak = '0;
    key_gap     = '0;
    for (int z = 0; z < ECHOES; z++) begin
      for (int l = ECHOES; l < CANDS; l++) begin
        key_gap = signed'({1'b0, cand_r[z].key}) - signed'({1'b0, cand_r[l].key});
        if (cand_r[l].valid && (key_gap >= -(KEY_W + 1)'(NEAR)) && (key_gap <= (KEY_W + 1)'(NEAR))) begin
          repeat_peak[z] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_T0) begin
      repeat_r <= repeat_peak;
    end
  end

  // ==========================================================================
  // Ranking
  // ==========================================================================

  // Candidate i beats j on a larger F, then on the earlier bin centre, then
  // as a zoom peak, and finally on the lower index so that every rank is
  // distinct.
  logic [CANDS-1:0][ CANDS-1:0] beats;
  logic [CANDS-1:0][ CANDS-1:0] beats_r;
  logic [CANDS-1:0][RANK_W-1:0] rank;
  logic [CANDS-1:0][RANK_W-1:0] rank_r;
  logic [CANDS-1:0]             valid;

  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      valid[i] = cand_r[i].valid;
    end
    for (int z = 0; z < ECHOES; z++) begin
      valid[z] = cand_r[z].valid && !repeat_r[z];
    end
  end

  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      for (int j = 0; j < CANDS; j++) begin
        if (i == j) begin
          beats[i][j] = 1'b0;
        end else if (cand_r[i].f != cand_r[j].f) begin
          beats[i][j] = cand_r[i].f > cand_r[j].f;
        end else if (cand_r[i].key != cand_r[j].key) begin
          beats[i][j] = cand_r[i].key < cand_r[j].key;
        end else if (cand_r[i].zoom != cand_r[j].zoom) begin
          beats[i][j] = cand_r[i].zoom;
        end else begin
          beats[i][j] = i < j;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < CANDS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < CANDS; j++) begin
        if (valid[j] && beats_r[j][i]) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_BASE) begin
      beats_r <= beats;
    end
    if (state_r == ST_RANK) begin
      rank_r <= rank;
    end
  end

  // ==========================================================================
  // Emission plan
  // ==========================================================================

  logic [ECHOES-1:0][CAND_IDX_W-1:0] order;
  logic [ECHOES-1:0][CAND_IDX_W-1:0] order_r;
  logic [FILL_W-1:0]                 reported;
  logic [FILL_W-1:0]                 reported_r;
  logic [STEP_W-1:0]                 step_r;
  logic [STEP_W-1:0]                 steps_r;
  logic [STEP_W-1:0]                 echo_step;
  logic                              step_last;

  always_comb begin
    order    = '0;
    reported = '0;
    for (int i = 0; i < CANDS; i++) begin
      if (valid[i] && (rank_r[i] < RANK_W'(ECHOES))) begin
        order[rank_r[i][SLOT_W-1:0]] = CAND_IDX_W'(i);
        reported                     = reported + 1'b1;
      end
    end
    if (job_r.drop) begin
      reported = '0;
    end
  end

  // A job with nothing to send still takes one step, which carries its
  // period-done flag through the output pipeline.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_r    <= '0;
      reported_r <= '0;
      steps_r    <= '0;
      step_r     <= '0;
    end else if (state_r == ST_ORDER) begin
      order_r    <= order;
      reported_r <= reported;
      steps_r    <= STEP_W'(job_r.col_first) + reported + STEP_W'(job_r.col_last);
      step_r     <= '0;
    end else if (state_r == ST_EMIT) begin
      step_r <= step_r + 1'b1;
    end
  end

  assign echo_step = step_r - STEP_W'(job_r.col_first);
  assign step_last = (step_r + 1'b1 >= steps_r);

  // ==========================================================================
  // Control
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_load) begin
            state_r <= ST_READ;
          end
        end
        ST_READ: begin
          if (read_step_r == STEP_W'(READS)) begin
            state_r <= ST_T0;
          end
        end
        ST_T0: begin
          if (!t0_wait) begin
            state_r <= ST_BASE;
          end
        end
        ST_BASE: begin
          state_r <= ST_RANK;
        end
        ST_RANK: begin
          state_r <= ST_ORDER;
        end
        ST_ORDER: begin
          state_r <= ST_EMIT;
        end
        ST_EMIT: begin
          if (step_last) begin
            state_r <= ST_IDLE;
          end
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  assign o_idle   = (state_r == ST_IDLE);
  assign o_t0_pop = (state_r == ST_EMIT) && step_last && job_r.col_last;

  // ==========================================================================
  // Output pipeline, select stage
  // ==========================================================================

  slot_e                    sel_kind;
  logic                     emit_valid;
  logic                     sel_valid_r;
  slot_e                    sel_kind_r;
  logic                     sel_done_r;
  echo_t                    sel_echo_r;
  logic        [SLOT_W-1:0] sel_index_r;
  logic        [  CH_W-1:0] sel_ch_r;
  logic                     sel_double_talk_r;
  logic                     sel_no_ref_r;
  logic signed [ SUM_W-1:0] sel_base_r;
  logic        [ CTX_W-1:0] sel_ctx_r;
  header_rec_t              sel_header_r;
  header_rec_t              header;

  assign emit_valid = (state_r == ST_EMIT);

  always_comb begin
    if (job_r.col_first && (step_r == '0)) begin
      sel_kind = SLOT_START;
    end else if (echo_step < reported_r) begin
      sel_kind = SLOT_ECHO;
    end else if (job_r.col_last) begin
      sel_kind = job_r.drop ? SLOT_END_DROP : SLOT_END;
    end else begin
      sel_kind = SLOT_NONE;
    end
  end

  always_comb begin
    header          = '0;
    header.beat     = BEAT_HEADER;
    header.col_addr = job_r.col_addr;
    header.col_seq  = job_r.col_seq;
    header.overrun  = job_r.overrun;
    header.no_ref   = job_r.no_ref;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
      sel_done_r  <= 1'b0;
    end else begin
      sel_valid_r <= emit_valid;
      sel_done_r  <= emit_valid && step_last && job_r.per_last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit_valid) begin
      sel_kind_r        <= sel_kind;
      sel_echo_r        <= cand_r[order_r[SLOT_W'(echo_step)]];
      sel_index_r       <= SLOT_W'(echo_step);
      sel_ch_r          <= job_r.ch;
      sel_double_talk_r <= double_talk_r;
      sel_no_ref_r      <= job_r.no_ref;
      sel_base_r        <= base_r;
      sel_ctx_r         <= job_r.ctx;
      sel_header_r      <= header;
    end
  end

  // ==========================================================================
  // Output pipeline, range stage
  // ==========================================================================

  logic                          sum_valid_r;
  slot_e                         sum_kind_r;
  logic                          sum_done_r;
  logic signed [      SUM_W-1:0] sum_r;
  logic                          sum_zoom_r;
  logic                          sum_sat_r;
  logic        [INTENSITY_W-1:0] sum_intensity_r;
  logic        [     CONF_W-1:0] sum_confidence_r;
  logic        [     SLOT_W-1:0] sum_index_r;
  logic        [       CH_W-1:0] sum_ch_r;
  logic                          sum_double_talk_r;
  logic                          sum_no_ref_r;
  header_rec_t                   sum_header_r;
  walk_t                         walk;

  assign walk = i_ctx[sel_ctx_r].walk[sel_echo_r.walk_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
      sum_done_r  <= 1'b0;
    end else begin
      sum_valid_r <= sel_valid_r;
      sum_done_r  <= sel_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sel_valid_r) begin
      sum_kind_r        <= sel_kind_r;
      sum_r             <= sel_base_r + SUM_W'(sel_echo_r.arrival) - SUM_W'(walk);
      sum_zoom_r        <= sel_echo_r.zoom;
      sum_sat_r         <= sel_echo_r.sat;
      sum_intensity_r   <= sel_echo_r.intensity;
      sum_confidence_r  <= sel_echo_r.confidence;
      sum_index_r       <= sel_index_r;
      sum_ch_r          <= sel_ch_r;
      sum_double_talk_r <= sel_double_talk_r;
      sum_no_ref_r      <= sel_no_ref_r;
      sum_header_r      <= sel_header_r;
    end
  end

  // ==========================================================================
  // Output pipeline, record stage
  // ==========================================================================

  echo_rec_t                 echo;
  logic signed [RANGE_W-1:0] range;
  logic                      rec_valid_r;
  rec_kind_e                 rec_kind_r;
  logic        [       63:0] rec_data_r;
  logic                      done_r;
  rec_kind_e                 rec_kind;
  logic        [       63:0] rec_data;

  always_comb begin
    if (sum_r > SUM_W'(RANGE_MAX)) begin
      range = RANGE_W'(RANGE_MAX);
    end else if (sum_r < SUM_W'(RANGE_MIN)) begin
      range = RANGE_W'(RANGE_MIN);
    end else begin
      range = RANGE_W'(sum_r);
    end
  end

  always_comb begin
    echo             = '0;
    echo.beat        = BEAT_ECHO;
    echo.ch          = sum_ch_r;
    echo.index       = sum_index_r;
    echo.double_talk = sum_double_talk_r;
    echo.no_ref      = sum_no_ref_r;
    echo.saturated   = sum_sat_r;
    echo.coarse_only = !sum_zoom_r;
    echo.range       = range;
    echo.intensity   = sum_intensity_r;
    echo.confidence  = sum_confidence_r;
  end

  always_comb begin
    case (sum_kind_r)
      SLOT_START: begin
        rec_kind = REC_START;
        rec_data = sum_header_r;
      end
      SLOT_ECHO: begin
        rec_kind = REC_ECHO;
        rec_data = echo;
      end
      SLOT_END_DROP: begin
        rec_kind = REC_END_DROP;
        rec_data = '0;
      end
      default: begin
        rec_kind = REC_END;
        rec_data = '0;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      rec_valid_r <= sum_valid_r && (sum_kind_r != SLOT_NONE);
      done_r      <= sum_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_valid_r) begin
      rec_kind_r <= rec_kind;
      rec_data_r <= rec_data;
    end
  end

  assign o_quiet     = o_idle && !sel_valid_r && !sum_valid_r && !done_r;
  assign o_rec_valid = rec_valid_r;
  assign o_rec_kind  = rec_kind_r;
  assign o_rec_data  = rec_data_r;
  assign o_per_done  = done_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (state_r == ST_IDLE));

  a_load_zoom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_job.kind == JOB_ZOOM));

  a_list_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_list_count <= FILL_W'(ECHOES)));

  a_ranks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_ORDER) |-> (reported <= FILL_W'(ECHOES)));

  a_job_zoom :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) |-> (job_r.kind == JOB_ZOOM));

  // u stays within G = 128 of the bin centre
  a_selected_echo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid_r && (sel_kind_r == SLOT_ECHO)
      |-> sel_echo_r.valid && (sel_echo_r.arrival + KEY_W'(COARSE_CENTRE) >= sel_echo_r.key)
          && (sel_echo_r.arrival <= sel_echo_r.key + KEY_W'(COARSE_CENTRE)));

  // reported echoes of a job leave in decreasing F
  logic [F_W-1:0] last_f_r;

  always_ff @(posedge i_clk) begin
    if (sel_valid_r && (sel_kind_r == SLOT_ECHO)) begin
      last_f_r <= sel_echo_r.f;
    end
  end

  a_f_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sel_valid_r && (sel_kind_r == SLOT_ECHO) && (sel_index_r != '0) |-> (sel_echo_r.f <= last_f_r));

  a_steps_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_EMIT) |-> (steps_r <= STEP_W'(ECHOES + 2)));

  a_no_echo_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r == ST_EMIT) && job_r.drop) |-> (sel_kind != SLOT_ECHO));
`endif

endmodule

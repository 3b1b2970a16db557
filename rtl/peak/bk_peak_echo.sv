// ============================================================================
// bk_peak_echo.sv : echo values and records of one job at a time
// ============================================================================

module bk_peak_echo
  import bk_pkg::*;
  import bk_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // finished list of a job
    input logic                      i_load,
    input logic                      i_load_tag,
    input pk_echo_t [    ECHOES-1:0] i_list,
    input logic     [ECHO_CNT_W-1:0] i_count,
    input pk_job_t                   i_job,

    output logic o_busy,
    output logic o_done,
    output logic o_done_tag,

    // records
    output logic             o_rec_valid,
    output rec_kind_e        o_rec_kind,
    output logic      [63:0] o_rec_data
);

  // ==========================================================================
  // Widths and states
  // ==========================================================================

  // The largest trial is 255^2 Q, below 2^65, and R is clamped below 2^66.
  localparam int CONF_W = R_W + 1;
  localparam int PROD_W = SHOTS_W + FPOS_W;
  localparam int SEL_W = 2;

  localparam int STEP_SHIFT = 14;  // Q 2^(2i) for bit 7
  localparam int SCALE_SHIFT = 11;
  localparam logic [15:0] INTENSITY_MAX = 16'hFFFF;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_RANK   = 3'd1,
    ST_SETUP  = 3'd2,
    ST_SEARCH = 3'd3,
    ST_EMIT   = 3'd4,
    ST_FINISH = 3'd5
  } state_e;

  state_e                               state_r;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  pk_echo_t [    ECHOES-1:0]            list_r;
  logic     [ECHO_CNT_W-1:0]            count_r;
  logic     [      CH_W-1:0]            ch_r;
  logic                                 coarse_r;
  logic                                 drop_r;
  logic                                 no_ref_r;
  logic                                 double_talk_r;
  logic                                 col_last_r;
  logic     [   SHOTS_W-1:0]            shots_r;
  logic                                 tag_r;
  logic     [    ECHOES-1:0][SEL_W-1:0] rank_r;
  logic     [     SEL_W-1:0]            index_r;

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_IDLE) && i_load) begin
      list_r        <= i_list;
      count_r       <= i_count;
      ch_r          <= i_job.ch;
      coarse_r      <= i_job.coarse;
      drop_r        <= i_job.drop;
      no_ref_r      <= i_job.no_ref;
      double_talk_r <= i_job.double_talk;
      col_last_r    <= i_job.col_last;
      shots_r       <= i_job.shots;
      tag_r         <= i_load_tag;
    end
  end

  // ==========================================================================
  // Rank by bin
  // ==========================================================================

  logic [ECHOES-1:0][SEL_W-1:0] rank_nxt;

  always_comb begin
    for (int k = 0; k < ECHOES; k++) begin
      rank_nxt[k] = '0;
      for (int j = 0; j < ECHOES; j++) begin
        if ((j != k) && (j < int'(count_r)) && (list_r[j].bin < list_r[k].bin)) begin
          rank_nxt[k] = rank_nxt[k] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_RANK) begin
      rank_r <= rank_nxt;
    end
  end

  // ==========================================================================
  // Selected echo
  // ==========================================================================

  pk_echo_t              pick;
  logic     [RBIN_W-1:0] cur_bin_r;
  logic     [   R_W-1:0] cur_r_r;
  logic                  cur_sat_r;
  logic     [PROD_W-1:0] product_r;

  always_comb begin
    pick = list_r[0];
    for (int k = 0; k < ECHOES; k++) begin
      if ((k < int'(count_r)) && (rank_r[k] == index_r)) begin
        pick = list_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_SETUP) begin
      cur_bin_r <= pick.bin;
      cur_r_r   <= pick.r;
      cur_sat_r <= pick.sat;
      product_r <= PROD_W'(shots_r) * PROD_W'(pick.f);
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
      step_r  <= CONF_W'(pick.q) << STEP_SHIFT;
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
  // Record fields
  // ==========================================================================

  logic      [PROD_W-1:0] scaled;
  logic      [      15:0] intensity;
  echo_rec_t              echo;

  assign scaled    = product_r >> SCALE_SHIFT;
  assign intensity = (scaled > PROD_W'(INTENSITY_MAX)) ? INTENSITY_MAX : scaled[15:0];

  always_comb begin
    echo             = '0;
    echo.beat        = BEAT_ECHO;
    echo.ch          = ch_r;
    echo.index       = index_r;
    echo.double_talk = double_talk_r;
    echo.no_ref      = no_ref_r;
    echo.saturated   = cur_sat_r;
    echo.coarse_only = 1'b1;
    echo.range       = signed'(RANGE_W'({cur_bin_r, 8'd128}));
    echo.intensity   = intensity;
    echo.confidence  = conf_r;
  end

  // ==========================================================================
  // Control
  // ==========================================================================

  logic             rec_valid_r;
  rec_kind_e        rec_kind_r;
  logic      [63:0] rec_data_r;
  logic             done_r;
  logic             echoes_wanted;

  assign echoes_wanted = coarse_r && !drop_r && (count_r != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      index_r     <= '0;
      rec_valid_r <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      rec_valid_r <= 1'b0;
      done_r      <= 1'b0;
      case (state_r)
        ST_IDLE: begin
          if (i_load) begin
            state_r <= ST_RANK;
          end
        end
        ST_RANK: begin
          index_r <= '0;
          state_r <= echoes_wanted ? ST_SETUP : ST_FINISH;
        end
        ST_SETUP: begin
          state_r <= ST_SEARCH;
        end
        ST_SEARCH: begin
          if (bit_r == 3'd0) begin
            state_r <= ST_EMIT;
          end
        end
        ST_EMIT: begin
          rec_valid_r <= 1'b1;
          index_r     <= index_r + 1'b1;
          if ((ECHO_CNT_W'(index_r) + 1'b1) == count_r) begin
            state_r <= ST_FINISH;
          end else begin
            state_r <= ST_SETUP;
          end
        end
        ST_FINISH: begin
          rec_valid_r <= coarse_r && col_last_r;
          done_r      <= 1'b1;
          state_r     <= ST_IDLE;
        end
        default: begin
          state_r <= ST_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_EMIT) begin
      rec_kind_r <= REC_ECHO;
      rec_data_r <= echo;
    end else begin
      rec_kind_r <= drop_r ? REC_END_DROP : REC_END;
      rec_data_r <= '0;
    end
  end

  assign o_busy      = (state_r != ST_IDLE);
  assign o_done      = done_r;
  assign o_done_tag  = tag_r;
  assign o_rec_valid = rec_valid_r;
  assign o_rec_kind  = rec_kind_r;
  assign o_rec_data  = rec_data_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_load_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (state_r == ST_IDLE));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_count <= ECHO_LIMIT));

  a_no_echo_on_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rec_valid && (o_rec_kind == REC_ECHO)) |-> !drop_r);
`endif

endmodule

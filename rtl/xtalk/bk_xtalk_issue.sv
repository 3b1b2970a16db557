// ============================================================================
// bk_xtalk_issue.sv : canceller MAC beats, energies and prediction
// ============================================================================

module bk_xtalk_issue
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic  [XT_R_W-1:0] i_range,
    input xval_t              i_x    [XT_X_LEN],

    // energies
    input  logic                i_energy_start,
    output logic                o_energy_busy,
    output logic                o_energy_done,
    output logic [ENERGY_W-1:0] o_energy      [SAMPLES],

    // prediction
    input  logic               i_pred_start,
    input  logic    [CH_W-1:0] i_pred_ch,
    output logic               o_pred_busy,
    output logic               o_y_ready,
    output lambda_t            o_y         [SAMPLES],

    // weight store read port
    output logic              o_rd_en,
    output logic   [CH_W-1:0] o_rd_ch,
    input  wword_t            i_rd_word,

    // batch filter and update
    input  logic               i_batch_active,
    input  logic               i_filt_valid,
    input  logic    [CH_W-1:0] i_filt_ch,
    input  sample_t            i_filt_sample,
    output logic               o_filt_take,
    input  logic               i_upd_valid,
    input  sample_t            i_upd_sample,
    input  weight_t            i_upd_step,
    output logic               o_upd_beat,
    output group_t             o_upd_group,
    output logic               o_upd_take,

    // MAC client port
    output logic                                         o_mac_valid,
    input  logic                                         i_mac_ready,
    output mac_ctl_t                                     o_mac_ctl,
    output logic signed [    LANES-1:0][    MAC_A_W-1:0] o_mac_a,
    output logic signed [    LANES-1:0][    MAC_A_W-1:0] o_mac_b,
    input  logic        [          1:0]                  i_mac_valid,
    input  logic        [MAC_TAG_W-1:0]                  i_mac_tag,
    input  logic signed [          1:0][MAC_ACC_W+4-1:0] i_mac_sum
);

  // ==========================================================================
  // Beat geometry
  // ==========================================================================

  localparam int HALF = LANES / 2;
  localparam int BEATS = TAPS / HALF;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(unsigned'(BEATS - 1));
  localparam int SUM_W = MAC_ACC_W + 4;
  localparam int PAIR_J_W = SAMPLE_W - 1;

  // Beats of one energy or prediction pass, ceil(R / 2). The count is
  // registered to keep the range input off the select path of the MAC
  // operands. The range is a column setting, which is settled a cycle before
  // any pass starts (range_settled_for_pass).
  logic [SAMPLE_W-1:0] pair_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_count_r <= '0;
    end else begin
      pair_count_r <= SAMPLE_W'((i_range + 1'b1) >> 1);
    end
  end

  // ==========================================================================
  // Energy and prediction sequencing
  // ==========================================================================

  typedef enum logic [1:0] {
    PRED_IDLE = 2'd0,
    PRED_LOAD = 2'd1,
    PRED_RUN  = 2'd2
  } pred_state_e;

  pred_state_e                pred_state_r;
  logic        [    CH_W-1:0] pred_ch_r;
  logic        [SAMPLE_W-1:0] pred_j_r;
  logic        [SAMPLE_W-1:0] pred_left_r;
  logic                       y_ready_r;
  logic                       energy_run_r;
  logic        [SAMPLE_W-1:0] energy_j_r;
  logic        [SAMPLE_W-1:0] energy_left_r;
  mac_kind_e                  seq_kind_r;
  logic        [  BEAT_W-1:0] seq_beat_r;
  logic        [  BEAT_W-1:0] filt_beat_r;
  logic        [  BEAT_W-1:0] upd_beat_r;

  mac_kind_e                  sel;
  logic                       beat_valid;
  logic                       advance;
  logic                       taken;
  logic                       seq_last;

  always_comb begin
    sel = KIND_NONE;
    if (seq_beat_r != '0) begin
      sel = seq_kind_r;
    end else if (pred_state_r == PRED_RUN && pred_j_r < pair_count_r) begin
      sel = KIND_PREDICT;
    end else if (energy_run_r && energy_j_r < pair_count_r) begin
      sel = KIND_ENERGY;
    end else if (i_batch_active && (i_filt_valid || i_upd_valid)) begin
      sel = KIND_BATCH;
    end
  end

  assign beat_valid  = (sel != KIND_NONE);
  assign advance     = !o_mac_valid || i_mac_ready;
  assign taken       = advance && beat_valid;
  assign seq_last    = (seq_beat_r == BEAT_LAST);

  assign o_rd_en     = (pred_state_r == PRED_LOAD);
  assign o_rd_ch     = pred_ch_r;

  assign o_filt_take = taken && sel == KIND_BATCH && i_filt_valid && filt_beat_r == BEAT_LAST;
  assign o_upd_beat  = taken && sel == KIND_BATCH && i_upd_valid;
  assign o_upd_group = group_t'(int'(upd_beat_r));
  assign o_upd_take  = o_upd_beat && upd_beat_r == BEAT_LAST;

  // result decode
  // the batch fields of the tag are read by the batch
  /* verilator lint_off UNUSEDSIGNAL */
  xt_tag_t result_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    pred_result;
  logic    energy_result;

  assign result_tag    = xt_tag_t'(i_mac_tag);
  assign pred_result   = i_mac_valid[0] && result_tag.kind == KIND_PREDICT;
  assign energy_result = i_mac_valid[0] && result_tag.kind == KIND_ENERGY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pred_state_r  <= PRED_IDLE;
      pred_ch_r     <= '0;
      pred_j_r      <= '0;
      pred_left_r   <= '0;
      y_ready_r     <= 1'b1;
      energy_run_r  <= 1'b0;
      energy_j_r    <= '0;
      energy_left_r <= '0;
      seq_kind_r    <= KIND_NONE;
      seq_beat_r    <= '0;
      filt_beat_r   <= '0;
      upd_beat_r    <= '0;
    end else begin
      // prediction requests
      if (i_pred_start && pair_count_r != '0) begin
        pred_state_r <= PRED_LOAD;
        pred_ch_r    <= i_pred_ch;
        pred_j_r     <= '0;
        pred_left_r  <= pair_count_r;
        y_ready_r    <= 1'b0;
      end else if (pred_state_r == PRED_LOAD) begin
        pred_state_r <= PRED_RUN;
      end else if (pred_state_r == PRED_RUN && pred_j_r == pair_count_r) begin
        pred_state_r <= PRED_IDLE;
      end

      // energy requests
      if (i_energy_start && pair_count_r != '0) begin
        energy_run_r  <= 1'b1;
        energy_j_r    <= '0;
        energy_left_r <= pair_count_r;
      end else if (energy_run_r && energy_j_r == pair_count_r) begin
        energy_run_r <= 1'b0;
      end

      // beats of the energy and the prediction
      if (taken && (sel == KIND_PREDICT || sel == KIND_ENERGY)) begin
        seq_kind_r <= sel;
        seq_beat_r <= seq_last ? '0 : seq_beat_r + 1'b1;
        if (seq_last && sel == KIND_PREDICT) pred_j_r <= pred_j_r + 1'b1;
        if (seq_last && sel == KIND_ENERGY) energy_j_r <= energy_j_r + 1'b1;
      end

      // beats of the batch
      if (taken && sel == KIND_BATCH) begin
        if (i_filt_valid) filt_beat_r <= (filt_beat_r == BEAT_LAST) ? '0 : filt_beat_r + 1'b1;
        if (i_upd_valid) upd_beat_r <= (upd_beat_r == BEAT_LAST) ? '0 : upd_beat_r + 1'b1;
      end

      // results
      if (pred_result) begin
        pred_left_r <= pred_left_r - 1'b1;
        if (pred_left_r == SAMPLE_W'(1)) y_ready_r <= 1'b1;
      end
      if (energy_result) begin
        energy_left_r <= energy_left_r - 1'b1;
      end
    end
  end

  assign o_pred_busy   = (pred_state_r != PRED_IDLE) || !y_ready_r;
  assign o_y_ready     = y_ready_r;
  assign o_energy_busy = energy_run_r || (energy_left_r != '0);
  assign o_energy_done = energy_result && energy_left_r == SAMPLE_W'(1);

  // ==========================================================================
  // Operands
  // ==========================================================================

  opnd_e                      half_src    [2];
  sample_t                    half_sample [2];
  logic     [1:0][BEAT_W-1:0] half_group;
  mac_ctl_t                   ctl;
  xt_tag_t                    tag;
  sample_t                    pass_sample;

  always_comb begin
    pass_sample = {
      ((sel == KIND_PREDICT) ? pred_j_r[PAIR_J_W-1:0] : energy_j_r[PAIR_J_W-1:0]), 1'b0
    };
    half_src = '{OPND_NONE, OPND_NONE};
    half_sample = '{'0, '0};
    half_group = '0;
    ctl = '0;
    tag = '0;
    unique case (sel)
      KIND_ENERGY, KIND_PREDICT: begin
        for (int h = 0; h < 2; h++) begin
          half_src[h]    = (sel == KIND_ENERGY) ? OPND_X : OPND_WEIGHT;
          half_sample[h] = pass_sample | sample_t'(h);
          half_group[h]  = seq_beat_r;
        end
        ctl.first  = {2{seq_beat_r == '0}};
        ctl.last   = {2{seq_last}};
        tag.kind   = sel;
        tag.sample = SAMPLE_W'(pass_sample >> 1);
      end
      KIND_BATCH: begin
        // An idle half loads zero products and closes at once, so it never
        // holds the arbiter or runs past the array's accumulation limit.
        ctl.first = 2'b11;
        ctl.last  = 2'b11;
        if (i_filt_valid) begin
          half_src[0]    = OPND_WEIGHT;
          half_sample[0] = i_filt_sample;
          half_group[0]  = filt_beat_r;
          ctl.first[0]   = (filt_beat_r == '0);
          ctl.last[0]    = (filt_beat_r == BEAT_LAST);
        end
        if (i_upd_valid) begin
          half_src[1]    = OPND_STEP;
          half_sample[1] = i_upd_sample;
          half_group[1]  = upd_beat_r;
        end
        tag.kind   = KIND_BATCH;
        tag.ch     = i_filt_ch;
        tag.sample = i_filt_sample;
        tag.filter = i_filt_valid;
        tag.update = i_upd_valid;
      end
      default: ;
    endcase
    ctl.tag = MAC_TAG_W'(tag);
  end

  // lane l of half h takes tap group * HALF + l and x[sample - tap]
  logic signed [LANES-1:0][MAC_A_W-1:0] lane_a;
  logic signed [LANES-1:0][MAC_A_W-1:0] lane_b;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int l = 0; l < HALF; l++) begin
        logic  [        3:0] tap;
        logic  [X_IDX_W-1:0] x_index;
        xval_t               x_value;
        tap              = 4'(int'(half_group[h]) * HALF + l);
        x_index          = X_IDX_W'(half_sample[h]) + X_IDX_W'(X_OFS) - X_IDX_W'(tap);
        x_value          = i_x[x_index];
        lane_b[h*HALF+l] = (half_src[h] == OPND_NONE) ? '0 : x_value;
        unique case (half_src[h])
          OPND_X:      lane_a[h*HALF+l] = x_value;
          OPND_WEIGHT: lane_a[h*HALF+l] = i_rd_word[tap];
          OPND_STEP:   lane_a[h*HALF+l] = i_upd_step;
          default:     lane_a[h*HALF+l] = '0;
        endcase
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_mac_valid <= 1'b0;
    end else if (advance) begin
      o_mac_valid <= beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (taken) begin
      o_mac_ctl <= ctl;
      o_mac_a   <= lane_a;
      o_mac_b   <= lane_b;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  // (sum + 2^13) >>> 14, then clamped to 16 bits
  localparam int ROUND_W = SUM_W + 1 - W_FRAC;

  function automatic lambda_t round_sat(input logic [SUM_W-1:0] sum);
    // the fraction bits only carry into the result
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SUM_W:0] biased;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ROUND_W-1:0] rounded;
    biased  = {sum[SUM_W-1], sum} + (SUM_W + 1)'(1 << (W_FRAC - 1));
    rounded = biased[SUM_W:W_FRAC];
    if (rounded[ROUND_W-1:LAMBDA_W-1] == '0 || rounded[ROUND_W-1:LAMBDA_W-1] == '1) begin
      return lambda_t'(rounded[LAMBDA_W-1:0]);
    end
    return rounded[ROUND_W-1] ? lambda_t'(16'h8000) : lambda_t'(16'h7fff);
  endfunction

  lambda_t                y_r         [SAMPLES];
  logic    [ENERGY_W-1:0] energy_r    [SAMPLES];
  sample_t                result_even;

  assign result_even = {result_tag.sample[PAIR_J_W-1:0], 1'b0};

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < 2; h++) begin
      if (i_mac_valid[h] && result_tag.kind == KIND_PREDICT) begin
        y_r[result_even|sample_t'(h)] <= round_sat(i_mac_sum[h]);
      end
      if (i_mac_valid[h] && result_tag.kind == KIND_ENERGY) begin
        energy_r[result_even|sample_t'(h)] <= ENERGY_W'(i_mac_sum[h]);
      end
    end
  end

  assign o_y      = y_r;
  assign o_energy = energy_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  mac_held_while_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mac_valid && !i_mac_ready |=> o_mac_valid && $stable(o_mac_ctl) && $stable(o_mac_a)
                                    && $stable(o_mac_b))
  else $error("MAC beat changed while stalled");

  prediction_not_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pred_start |-> !o_pred_busy)
  else $error("prediction requested while one is running");

  range_settled_for_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pred_start || i_energy_start || (pred_state_r != PRED_IDLE) || energy_run_r
    |-> $stable(i_range))
  else $error("range changed at the start of a pass or during it");

  energy_not_restarted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_energy_start |-> !o_energy_busy)
  else $error("energies requested while running");

  batch_alone_on_array :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_batch_active |-> !o_energy_busy && !o_pred_busy)
  else $error("batch overlaps the energies or a prediction");

  energy_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    energy_result |-> !i_mac_sum[0][SUM_W-1] && !i_mac_sum[1][SUM_W-1])
  else $error("negative energy");

  prediction_results_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pred_result |-> pred_left_r != '0)
  else $error("prediction result without a beat");
`endif
  // verilog_format: on

endmodule

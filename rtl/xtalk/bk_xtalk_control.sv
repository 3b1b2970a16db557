// ============================================================================
// bk_xtalk_control.sv : canceller column control, regressor and weight read
// ============================================================================

module bk_xtalk_control
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
#(
    parameter int NUM_CH   = 32,
    parameter int D_ADDR_W = $clog2(NUM_CH * SAMPLES)
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input xtalk_ctx_t [NUM_CTX-1:0]             i_ctx,
    input logic       [NUM_CTX-1:0][NUM_CH-1:0] i_ctx_chan_en,

    // input beats
    input logic      i_beat_valid,
    input logic      i_beat_ready,
    // some fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input lam_beat_t i_beat,
    /* verilator lint_on UNUSEDSIGNAL */

    // stream
    output logic        [XT_R_W-1:0] o_range,
    output logic        [       2:0] o_pre_log2,
    output logic        [   KQ2_W:0] o_kq2_twice,
    output logic        [ KQ2_W+2:0] o_kq2_eight,
    output logic                     o_dt_on,
    output logic signed [      24:0] o_dt_thr,
    output logic                     o_ref_ok,
    input  logic                     i_ref_take,
    input  logic                     i_col_end,
    input  logic                     i_col_drop,
    input  logic                     i_col_no_ref,
    input  logic        [NUM_CH-1:0] i_fired,

    // regressor and energies
    output xval_t o_x           [XT_X_LEN],
    output logic  o_energy_start,
    input  logic  i_energy_busy,
    input  logic  i_pred_busy,

    // normalization
    output logic [ MU_W-1:0] o_mu,
    output logic [EPS_W-1:0] o_eps,
    input  logic             i_norm_busy,

    // batch
    output logic              o_batch_start,
    output logic [NUM_CH-1:0] o_adapt,
    input  logic              i_batch_active,
    input  logic              i_batch_done,
    input  logic              i_batch_rd_req,
    input  logic [  CH_W-1:0] i_batch_rd_ch,
    output logic              o_batch_rd_en,
    input  logic              i_filt_valid,
    input  logic              i_filt_take,

    // stored d values
    input  logic [         1:0]               i_d_wr_en,
    input  logic [         1:0][D_ADDR_W-1:0] i_d_wr_addr,
    input  logic [         1:0][     D_W-1:0] i_d_wr_data,
    input  logic [         1:0]               i_d_rd_en,
    input  logic [         1:0][D_ADDR_W-1:0] i_d_rd_addr,
    output logic [         1:0][     D_W-1:0] o_d_rd_data,
    output logic                              o_ram_a_en,
    output logic                              o_ram_a_we,
    output logic [D_ADDR_W-1:0]               o_ram_a_addr,
    output logic [     D_W-1:0]               o_ram_a_wdata,
    input  logic [     D_W-1:0]               i_ram_a_rdata,
    output logic                              o_ram_b_en,
    output logic                              o_ram_b_we,
    output logic [D_ADDR_W-1:0]               o_ram_b_addr,
    output logic [     D_W-1:0]               o_ram_b_wdata,
    input  logic [     D_W-1:0]               i_ram_b_rdata,

    // weight store
    input  logic              i_issue_rd_en,
    input  logic   [CH_W-1:0] i_issue_rd_ch,
    output logic              o_wstore_clear,
    output logic              o_wstore_rd_en,
    output logic   [CH_W-1:0] o_wstore_rd_ch,
    input  wword_t            i_wstore_rd_word,

    // host
    input  logic                    i_cal,
    input  logic        [CAL_W-1:0] i_cal_cols,
    output logic                    o_cal_pending,
    output logic                    o_calibrated,
    output logic                    o_cal_busy,
    output logic                    o_cal_done,
    input  logic                    i_wsel_write,
    input  logic        [ CH_W-1:0] i_wsel_ch,
    input  logic        [      3:0] i_wsel_tap,
    output logic signed [  W_W-1:0] o_wdata,
    output logic                    o_wdata_valid,
    output logic                    o_busy
);

  localparam logic [XT_R_W-1:0] R_MAX = XT_R_W'(unsigned'(XT_R_MAX));
  localparam logic [PAIR_W-1:0] REF_LAST = PAIR_W'(unsigned'(REF_PAIR_LAST));

  // ==========================================================================
  // Column context
  // ==========================================================================

  // The slot of the reference job holds for the whole column and its batch,
  // so the fields below are registered from it every cycle.
  logic        [ CTX_W-1:0] col_ctx_r;
  // xt_align is read from the reference job's slot only
  /* verilator lint_off UNUSEDSIGNAL */
  xtalk_ctx_t               col_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ KQ2_W-1:0] kq2;
  logic        [XT_R_W-1:0] range_r;
  logic        [       2:0] col_pre_r;
  logic        [       2:0] zoom_pre_r;
  logic                     zoom_beat_r;
  logic        [       2:0] beat_pre;
  logic        [   KQ2_W:0] kq2_twice_r;
  logic        [ KQ2_W+2:0] kq2_eight_r;
  logic                     dt_on_r;
  logic signed [      24:0] dt_thr_r;
  xval_t                    x_max_r;
  logic        [NUM_CH-1:0] col_chan_en;

  assign col_ctx     = i_ctx[col_ctx_r];
  assign col_chan_en = i_ctx_chan_en[col_ctx_r];
  assign kq2         = KQ2_W'(col_ctx.k) * KQ2_W'(col_ctx.k);

  always_ff @(posedge i_clk) begin
    range_r     <= (col_ctx.xt_range > R_MAX) ? R_MAX : col_ctx.xt_range;
    col_pre_r   <= (col_ctx.pre_len_log2 > 3'd6) ? 3'd6 : col_ctx.pre_len_log2;
    kq2_twice_r <= {kq2, 1'b0};
    kq2_eight_r <= {kq2, 3'b0};
    dt_on_r     <= (col_ctx.xt_dt_gain != '0) && (x_max_r > 0);
    dt_thr_r    <= $signed({1'b0, col_ctx.xt_dt_gain}) * x_max_r;
  end

  assign o_range     = range_r;
  assign o_kq2_twice = kq2_twice_r;
  assign o_kq2_eight = kq2_eight_r;
  assign o_dt_on     = dt_on_r;
  assign o_dt_thr    = dt_thr_r;
  assign o_mu        = col_ctx.xt_mu;
  assign o_eps       = col_ctx.xt_eps;

  // ==========================================================================
  // Ambient length of the beat in stage 0
  // ==========================================================================

  // A zoom job belongs to another column than the reference job, so its
  // pre-pulse length comes from its own context. The stream registers a
  // taken beat into its stage 0 in the same cycle as these two flops.
  assign beat_pre    = i_ctx[i_beat.job.ctx].pre_len_log2;
  assign o_pre_log2  = zoom_beat_r ? zoom_pre_r : col_pre_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zoom_beat_r <= 1'b0;
      zoom_pre_r  <= '0;
    end else if (i_beat_valid && i_beat_ready) begin
      zoom_beat_r <= (i_beat.job.kind == JOB_ZOOM);
      zoom_pre_r  <= (beat_pre > 3'd6) ? 3'd6 : beat_pre;
    end
  end

  // ==========================================================================
  // Regressor
  // ==========================================================================

  localparam int IDX_W = 8;

  /* verilator lint_off UNUSEDSIGNAL */
  xtalk_ctx_t               ref_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     ref_capture;
  logic                     ref_first;
  logic        [XT_R_W-1:0] ref_range;
  logic signed [ IDX_W-1:0] ref_index   [       2];
  logic        [       1:0] ref_in_x;
  logic        [       1:0] ref_in_max;
  xval_t                    ref_value   [       2];
  xval_t                    x_r         [XT_X_LEN];
  xval_t                    x_max_base;
  xval_t                    x_max_next;

  assign ref_ctx     = i_ctx[i_beat.job.ctx];
  assign ref_capture = i_ref_take && !i_beat.job.drop;
  assign ref_first   = (i_beat.pair == '0);
  assign ref_range   = (ref_ctx.xt_range > R_MAX) ? R_MAX : ref_ctx.xt_range;

  // entry of x for reference bin j is j - xt_align + 15
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      ref_index[h] = IDX_W'($signed({1'b0, i_beat.pair[SAMPLE_W-1:0], 1'(h)})) -
          IDX_W'($signed({1'b0, ref_ctx.xt_align})) + IDX_W'(X_OFS);
      ref_in_x[h] = (ref_index[h] >= 0) && (ref_index[h] < IDX_W'(XT_X_LEN));
      ref_in_max[h] = (ref_index[h] >= 0) &&
          (ref_index[h] < $signed({2'b0, ref_range}) + IDX_W'(X_OFS));
      ref_value[h] = i_beat.nodata[h] ? '0 : i_beat.lambda[h];
    end
  end

  // Window entries that fall outside the reference bins count as zero.
  always_comb begin
    if (!ref_first) begin
      x_max_base = x_max_r;
    end else if (int'(ref_ctx.xt_align) < X_OFS
                 || int'(ref_ctx.xt_align) + int'(ref_range) > REF_COARSE_BINS) begin
      x_max_base = '0;
    end else begin
      x_max_base = xval_t'(16'h8000);
    end
    x_max_next = x_max_base;
    for (int h = 0; h < 2; h++) begin
      if (ref_in_max[h] && ref_value[h] > x_max_next) x_max_next = ref_value[h];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int e = 0; e < XT_X_LEN; e++) x_r[e] <= '0;
      x_max_r <= '0;
    end else if (ref_capture) begin
      for (int e = 0; e < XT_X_LEN; e++) begin
        if (ref_in_x[0] && ref_index[0] == IDX_W'(e)) begin
          x_r[e] <= ref_value[0];
        end else if (ref_in_x[1] && ref_index[1] == IDX_W'(e)) begin
          x_r[e] <= ref_value[1];
        end else if (ref_first) begin
          x_r[e] <= '0;
        end
      end
      x_max_r <= x_max_next;
    end
  end

  assign o_x            = x_r;
  assign o_energy_start = ref_capture && i_beat.pair == REF_LAST;

  // ==========================================================================
  // Column control, hold-over and calibration
  // ==========================================================================

  logic              col_open_r;
  logic              col_cal_r;
  logic              batch_pending_r;
  logic              batch_start;
  logic [NUM_CH-1:0] adapt_r;
  logic [HOLD_W-1:0] hold_r          [NUM_CH];
  logic              cal_pending_r;
  logic [ CAL_W-1:0] cal_cols_r;
  logic [ CAL_W-1:0] cal_left_r;
  logic              cal_busy_r;
  logic              cal_last_r;
  logic              calibrated_r;
  logic              cal_done_r;
  logic              cal_take;
  logic              col_keep;
  logic              col_cal;

  assign o_ref_ok = !col_open_r && !batch_pending_r && !i_batch_active && !i_norm_busy
                    && !i_energy_busy && !i_pred_busy;
  assign cal_take = ref_capture && ref_first && cal_pending_r;
  assign col_keep = i_col_end && !i_col_drop;
  assign col_cal = col_cal_r && !i_col_no_ref;
  assign batch_start = batch_pending_r && !i_norm_busy && !i_energy_busy && !i_batch_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      col_ctx_r       <= '0;
      col_open_r      <= 1'b0;
      col_cal_r       <= 1'b0;
      batch_pending_r <= 1'b0;
      adapt_r         <= '0;
      for (int c = 0; c < NUM_CH; c++) hold_r[c] <= '0;
      cal_pending_r <= 1'b0;
      cal_cols_r    <= '0;
      cal_left_r    <= '0;
      cal_busy_r    <= 1'b0;
      cal_last_r    <= 1'b0;
      calibrated_r  <= 1'b0;
      cal_done_r    <= 1'b0;
    end else begin
      cal_done_r <= 1'b0;

      // column start
      if (i_ref_take && ref_first) begin
        col_ctx_r  <= i_beat.job.ctx;
        col_open_r <= 1'b1;
      end
      if (ref_capture && ref_first) begin
        col_cal_r <= cal_pending_r || (cal_left_r != '0);
      end

      // calibration command
      if (i_cal) begin
        cal_pending_r <= 1'b1;
        cal_cols_r    <= i_cal_cols;
      end else if (cal_take) begin
        cal_pending_r <= 1'b0;
      end
      if (cal_take) begin
        cal_left_r <= (cal_cols_r == '0) ? CAL_W'(1) : cal_cols_r;
        cal_busy_r <= 1'b1;
        cal_last_r <= 1'b0;
      end

      // column end
      if (i_col_end) begin
        col_open_r <= 1'b0;
      end
      if (col_keep) begin
        batch_pending_r <= 1'b1;
        for (int c = 0; c < NUM_CH; c++) begin
          adapt_r[c] <= col_cal || (!i_col_no_ref && calibrated_r && col_ctx.xt_adapt
                                    && col_chan_en[c] && !i_fired[c] && hold_r[c] == '0);
          if (col_cal) begin
            hold_r[c] <= '0;
          end else if (i_fired[c]) begin
            hold_r[c] <= col_ctx.xt_hold;
          end else if (hold_r[c] != '0) begin
            hold_r[c] <= hold_r[c] - 1'b1;
          end
        end
        if (col_cal) begin
          cal_left_r <= cal_left_r - 1'b1;
          cal_last_r <= (cal_left_r == CAL_W'(1));
        end
      end

      // batch
      if (batch_start) begin
        batch_pending_r <= 1'b0;
      end
      if (i_batch_done && cal_last_r) begin
        cal_last_r   <= 1'b0;
        cal_busy_r   <= 1'b0;
        calibrated_r <= 1'b1;
        cal_done_r   <= 1'b1;
      end
    end
  end

  assign o_batch_start = batch_start;
  assign o_adapt       = adapt_r;
  assign o_cal_pending = cal_pending_r;
  assign o_calibrated  = calibrated_r;
  assign o_cal_busy    = cal_busy_r;
  assign o_cal_done    = cal_done_r;
  assign o_busy        = i_energy_busy || i_norm_busy || batch_pending_r || i_batch_active;

  // filter slot handshake of the batch read
  logic batch_rd_en;

  assign batch_rd_en   = i_batch_rd_req && (!i_filt_valid || i_filt_take);
  assign o_batch_rd_en = batch_rd_en;

  // ==========================================================================
  // Stored d values
  // ==========================================================================

  // The stream writes on both ports and the batch reads on both.
  assign o_ram_a_en    = i_batch_active ? i_d_rd_en[0] : i_d_wr_en[0];
  assign o_ram_a_we    = !i_batch_active;
  assign o_ram_a_addr  = i_batch_active ? i_d_rd_addr[0] : i_d_wr_addr[0];
  assign o_ram_a_wdata = i_d_wr_data[0];
  assign o_ram_b_en    = i_batch_active ? i_d_rd_en[1] : i_d_wr_en[1];
  assign o_ram_b_we    = !i_batch_active;
  assign o_ram_b_addr  = i_batch_active ? i_d_rd_addr[1] : i_d_wr_addr[1];
  assign o_ram_b_wdata = i_d_wr_data[1];
  assign o_d_rd_data   = {i_ram_b_rdata, i_ram_a_rdata};

  // ==========================================================================
  // Weight store and weight read register
  // ==========================================================================

  logic            fetch_pending_r;
  logic            fetch_wait_r;
  logic [CH_W-1:0] fetch_ch_r;
  logic [     3:0] fetch_tap_r;
  logic            host_rd;

  assign host_rd = fetch_pending_r && !i_batch_active && !i_pred_busy && !i_issue_rd_en;
  assign o_wstore_rd_en = i_issue_rd_en || batch_rd_en || host_rd;
  assign o_wstore_rd_ch = i_issue_rd_en ? i_issue_rd_ch : (batch_rd_en ? i_batch_rd_ch : fetch_ch_r);
  assign o_wstore_clear = cal_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_pending_r <= 1'b0;
      fetch_wait_r    <= 1'b0;
      fetch_ch_r      <= '0;
      fetch_tap_r     <= '0;
      o_wdata         <= '0;
      o_wdata_valid   <= 1'b0;
    end else if (i_wsel_write) begin
      fetch_pending_r <= 1'b1;
      fetch_wait_r    <= 1'b0;
      fetch_ch_r      <= i_wsel_ch;
      fetch_tap_r     <= i_wsel_tap;
      o_wdata_valid   <= 1'b0;
    end else begin
      if (host_rd) begin
        fetch_pending_r <= 1'b0;
      end
      fetch_wait_r <= host_rd;
      if (fetch_wait_r) begin
        o_wdata       <= (int'(fetch_ch_r) < NUM_CH) ? i_wstore_rd_word[fetch_tap_r] : '0;
        o_wdata_valid <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  one_weight_reader :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_issue_rd_en, batch_rd_en, host_rd}))
  else $error("two readers on the weight store port");

  batch_never_with_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_take |-> !i_batch_active && !batch_pending_r)
  else $error("reference job accepted while the batch runs");

  d_ram_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_batch_active |-> i_d_wr_en == '0)
  else $error("stream wrote d while the batch reads it");

  batch_after_normalization :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    batch_start |-> !i_norm_busy && !i_energy_busy)
  else $error("batch started before the normalization");

  disabled_channel_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    col_keep && !col_cal |=> (o_adapt & ~col_chan_en) == '0)
  else $error("disabled channel adapts outside calibration");

  column_end_inside_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_col_end |-> col_open_r)
  else $error("column end without a reference job");

  // d written in this column before the batch reads it
  logic [NUM_CH*SAMPLES-1:0] d_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (i_ref_take && ref_first)) begin
      d_written_r <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (i_d_wr_en[h]) d_written_r[i_d_wr_addr[h]] <= 1'b1;
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_d_checks
    d_written_before_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_batch_active && i_d_rd_en[h] |-> d_written_r[i_d_rd_addr[h]])
    else $error("batch read a d value not written in this column");
  end

  weight_select_clears_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wsel_write |=> !o_wdata_valid)
  else $error("XT_WDATA valid across a new selection");

  calibration_command_latched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cal |=> o_cal_pending)
  else $error("calibration command lost");

  calibration_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cal_done |=> !o_cal_done)
  else $error("CAL_DONE longer than one cycle");
`endif
  // verilog_format: on

endmodule

// ============================================================================
// bk_xtalk.sv : crosstalk canceller with NLMS adaptation
// ============================================================================

module bk_xtalk
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
#(
    parameter int NUM_CH  = 32,
    parameter int LANES   = 32,
    parameter int MAC_LAT = 8
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input xtalk_ctx_t [NUM_CTX-1:0] i_ctx,

    input  logic      i_valid,
    output logic      o_ready,
    input  lam_beat_t i_beat,

    output logic     o_valid,
    input  logic     i_ready,
    output xt_beat_t o_beat,

    output logic                                         o_mac_valid,
    input  logic                                         i_mac_ready,
    output mac_ctl_t                                     o_mac_ctl,
    output logic signed [    LANES-1:0][    MAC_A_W-1:0] o_mac_a,
    output logic signed [    LANES-1:0][    MAC_A_W-1:0] o_mac_b,
    input  logic        [          1:0]                  i_mac_valid,
    input  logic        [MAC_TAG_W-1:0]                  i_mac_tag,
    input  logic signed [    LANES-1:0][  MAC_ACC_W-1:0] i_mac_lane,
    input  logic signed [          1:0][MAC_ACC_W+4-1:0] i_mac_sum,

    input  logic             i_cal,
    input  logic [CAL_W-1:0] i_cal_cols,
    output logic             o_cal_pending,
    output logic             o_calibrated,
    output logic             o_cal_busy,
    output logic             o_cal_done,

    input  logic                   i_wsel_write,
    input  logic        [CH_W-1:0] i_wsel_ch,
    input  logic        [     3:0] i_wsel_tap,
    output logic signed [ W_W-1:0] o_wdata,
    output logic                   o_wdata_valid,

    output logic o_busy
);

  localparam int D_ADDR_W = $clog2(NUM_CH * SAMPLES);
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
  logic        [       2:0] pre_log2;
  logic        [   KQ2_W:0] kq2_twice_r;
  logic        [ KQ2_W+2:0] kq2_eight_r;
  logic                     dt_on_r;
  logic signed [      24:0] dt_thr_r;
  xval_t                    x_max_r;

  assign col_ctx = i_ctx[col_ctx_r];
  assign kq2     = KQ2_W'(col_ctx.k) * KQ2_W'(col_ctx.k);

  always_ff @(posedge i_clk) begin
    range_r     <= (col_ctx.xt_range > R_MAX) ? R_MAX : col_ctx.xt_range;
    col_pre_r   <= (col_ctx.pre_len_log2 > 3'd6) ? 3'd6 : col_ctx.pre_len_log2;
    kq2_twice_r <= {kq2, 1'b0};
    kq2_eight_r <= {kq2, 3'b0};
    dt_on_r     <= (col_ctx.xt_dt_gain != '0) && (x_max_r > 0);
    dt_thr_r    <= $signed({1'b0, col_ctx.xt_dt_gain}) * x_max_r;
  end

  // ==========================================================================
  // Ambient length of the beat in stage 0
  // ==========================================================================

  // A zoom job belongs to another column than the reference job, so its
  // pre-pulse length comes from its own context. The stream registers a
  // taken beat into its stage 0 in the same cycle as these two flops.
  assign beat_pre = i_ctx[i_beat.job.ctx].pre_len_log2;
  assign pre_log2 = zoom_beat_r ? zoom_pre_r : col_pre_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zoom_beat_r <= 1'b0;
      zoom_pre_r  <= '0;
    end else if (i_valid && o_ready) begin
      zoom_beat_r <= (i_beat.job.kind == JOB_ZOOM);
      zoom_pre_r  <= (beat_pre > 3'd6) ? 3'd6 : beat_pre;
    end
  end

  // ==========================================================================
  // Stream
  // ==========================================================================

  logic                               ref_ok;
  logic                               ref_take;
  logic                               pred_start;
  logic    [  CH_W-1:0]               pred_ch;
  logic                               y_ready;
  lambda_t                            y          [SAMPLES];
  logic    [       1:0]               d_wr_en;
  logic    [       1:0][D_ADDR_W-1:0] d_wr_addr;
  logic    [       1:0][     D_W-1:0] d_wr_data;
  logic                               col_end;
  logic                               col_drop;
  logic                               col_no_ref;
  logic    [NUM_CH-1:0]               fired;

  bk_xtalk_stream #(
      .NUM_CH  (NUM_CH),
      .D_ADDR_W(D_ADDR_W)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_range     (range_r),
      .i_pre_log2  (pre_log2),
      .i_kq2_twice (kq2_twice_r),
      .i_kq2_eight (kq2_eight_r),
      .i_dt_on     (dt_on_r),
      .i_dt_thr    (dt_thr_r),
      .i_ref_ok    (ref_ok),
      .i_valid     (i_valid),
      .o_ready     (o_ready),
      .i_beat      (i_beat),
      .o_valid     (o_valid),
      .i_ready     (i_ready),
      .o_beat      (o_beat),
      .o_ref_take  (ref_take),
      .o_pred_start(pred_start),
      .o_pred_ch   (pred_ch),
      .i_y_ready   (y_ready),
      .i_y         (y),
      .o_d_wr_en   (d_wr_en),
      .o_d_wr_addr (d_wr_addr),
      .o_d_wr_data (d_wr_data),
      .o_col_end   (col_end),
      .o_col_drop  (col_drop),
      .o_col_no_ref(col_no_ref),
      .o_fired     (fired)
  );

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
  assign ref_capture = ref_take && !i_beat.job.drop;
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

  // ==========================================================================
  // MAC beats
  // ==========================================================================

  logic                   energy_start;
  logic                   energy_busy;
  logic                   energy_done;
  logic    [ENERGY_W-1:0] energy       [SAMPLES];
  logic                   pred_busy;
  logic                   issue_rd_en;
  logic    [    CH_W-1:0] issue_rd_ch;
  wword_t                 rd_word;
  logic                   batch_active;
  logic                   filt_valid;
  logic    [    CH_W-1:0] filt_ch;
  sample_t                filt_sample;
  logic                   filt_take;
  logic                   upd_valid;
  sample_t                upd_sample;
  weight_t                upd_step;
  logic                   upd_beat;
  group_t                 upd_group;
  logic                   upd_take;

  assign energy_start = ref_capture && i_beat.pair == REF_LAST;

  bk_xtalk_issue #(
      .LANES(LANES)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_range       (range_r),
      .i_x           (x_r),
      .i_energy_start(energy_start),
      .o_energy_busy (energy_busy),
      .o_energy_done (energy_done),
      .o_energy      (energy),
      .i_pred_start  (pred_start),
      .i_pred_ch     (pred_ch),
      .o_pred_busy   (pred_busy),
      .o_y_ready     (y_ready),
      .o_y           (y),
      .o_rd_en       (issue_rd_en),
      .o_rd_ch       (issue_rd_ch),
      .i_rd_word     (rd_word),
      .i_batch_active(batch_active),
      .i_filt_valid  (filt_valid),
      .i_filt_ch     (filt_ch),
      .i_filt_sample (filt_sample),
      .o_filt_take   (filt_take),
      .i_upd_valid   (upd_valid),
      .i_upd_sample  (upd_sample),
      .i_upd_step    (upd_step),
      .o_upd_beat    (upd_beat),
      .o_upd_group   (upd_group),
      .o_upd_take    (upd_take),
      .o_mac_valid   (o_mac_valid),
      .i_mac_ready   (i_mac_ready),
      .o_mac_ctl     (o_mac_ctl),
      .o_mac_a       (o_mac_a),
      .o_mac_b       (o_mac_b),
      .i_mac_valid   (i_mac_valid),
      .i_mac_tag     (i_mac_tag),
      .i_mac_sum     (i_mac_sum)
  );

  // ==========================================================================
  // Normalization
  // ==========================================================================

  logic           norm_busy;
  logic [Q_W-1:0] quot      [SAMPLES];
  logic [Z_W-1:0] shift     [SAMPLES];

  bk_xtalk_norm u_norm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (energy_done),
      .i_range (range_r),
      .i_mu    (col_ctx.xt_mu),
      .i_eps   (col_ctx.xt_eps),
      .i_energy(energy),
      .o_busy  (norm_busy),
      .o_quot  (quot),
      .o_shift (shift)
  );

  // ==========================================================================
  // Column control, hold-over and calibration
  // ==========================================================================

  logic              col_open_r;
  logic              col_cal_r;
  logic              batch_pending_r;
  logic              batch_start;
  logic              batch_done;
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

  assign ref_ok      = !col_open_r && !batch_pending_r && !batch_active && !norm_busy
                       && !energy_busy && !pred_busy;
  assign cal_take = ref_capture && ref_first && cal_pending_r;
  assign col_keep = col_end && !col_drop;
  assign col_cal = col_cal_r && !col_no_ref;
  assign batch_start = batch_pending_r && !norm_busy && !energy_busy && !batch_active;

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
      if (ref_take && ref_first) begin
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
      if (col_end) begin
        col_open_r <= 1'b0;
      end
      if (col_keep) begin
        batch_pending_r <= 1'b1;
        for (int c = 0; c < NUM_CH; c++) begin
          adapt_r[c] <= col_cal || (!col_no_ref && calibrated_r && col_ctx.xt_adapt
                                    && !fired[c] && hold_r[c] == '0);
          if (col_cal) begin
            hold_r[c] <= '0;
          end else if (fired[c]) begin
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
      if (batch_done && cal_last_r) begin
        cal_last_r   <= 1'b0;
        cal_busy_r   <= 1'b0;
        calibrated_r <= 1'b1;
        cal_done_r   <= 1'b1;
      end
    end
  end

  assign o_cal_pending = cal_pending_r;
  assign o_calibrated  = calibrated_r;
  assign o_cal_busy    = cal_busy_r;
  assign o_cal_done    = cal_done_r;
  assign o_busy        = energy_busy || norm_busy || batch_pending_r || batch_active;

  // ==========================================================================
  // Adaptation batch
  // ==========================================================================

  logic                                    batch_rd_req;
  logic                                    batch_rd_en;
  logic        [   CH_W-1:0]               batch_rd_ch;
  logic                                    wr_en;
  logic        [   CH_W-1:0]               wr_ch;
  group_t                                  wr_group;
  logic signed [LANES/2-1:0][ DELTA_W-1:0] wr_delta;
  logic        [        1:0]               d_rd_en;
  logic        [        1:0][D_ADDR_W-1:0] d_rd_addr;
  logic        [        1:0][     D_W-1:0] d_rd_data;

  bk_xtalk_batch #(
      .NUM_CH  (NUM_CH),
      .LANES   (LANES),
      .MAC_LAT (MAC_LAT),
      .D_ADDR_W(D_ADDR_W)
  ) u_batch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (batch_start),
      .i_adapt      (adapt_r),
      .i_range      (range_r),
      .o_active     (batch_active),
      .o_done       (batch_done),
      .o_rd_req     (batch_rd_req),
      .o_rd_ch      (batch_rd_ch),
      .i_rd_en      (batch_rd_en),
      .o_wr_en      (wr_en),
      .o_wr_ch      (wr_ch),
      .o_wr_group   (wr_group),
      .o_wr_delta   (wr_delta),
      .o_d_rd_en    (d_rd_en),
      .o_d_rd_addr  (d_rd_addr),
      .i_d_rd_data  (d_rd_data),
      .i_quot       (quot),
      .i_shift      (shift),
      .o_filt_valid (filt_valid),
      .o_filt_ch    (filt_ch),
      .o_filt_sample(filt_sample),
      .i_filt_take  (filt_take),
      .o_upd_valid  (upd_valid),
      .o_upd_sample (upd_sample),
      .o_upd_step   (upd_step),
      .i_upd_beat   (upd_beat),
      .i_upd_group  (upd_group),
      .i_upd_take   (upd_take),
      .i_mac_valid  (i_mac_valid),
      .i_mac_tag    (i_mac_tag),
      .i_mac_lane   (i_mac_lane),
      .i_mac_sum0   (i_mac_sum[0])
  );

  // filter slot handshake of the batch read
  assign batch_rd_en = batch_rd_req && (!filt_valid || filt_take);

  // ==========================================================================
  // Stored d values
  // ==========================================================================

  // The stream writes on both ports and the batch reads on both.
  logic                a_en;
  logic                a_we;
  logic [D_ADDR_W-1:0] a_addr;
  logic [     D_W-1:0] a_wdata;
  logic [     D_W-1:0] a_rdata;
  logic                b_en;
  logic                b_we;
  logic [D_ADDR_W-1:0] b_addr;
  logic [     D_W-1:0] b_rdata;

  assign a_en      = batch_active ? d_rd_en[0] : d_wr_en[0];
  assign a_we      = !batch_active;
  assign a_addr    = batch_active ? d_rd_addr[0] : d_wr_addr[0];
  assign a_wdata   = d_wr_data[0];
  assign b_en      = batch_active ? d_rd_en[1] : d_wr_en[1];
  assign b_we      = !batch_active;
  assign b_addr    = batch_active ? d_rd_addr[1] : d_wr_addr[1];
  assign d_rd_data = {b_rdata, a_rdata};

  bk_ram_2p #(
      .DEPTH(NUM_CH * SAMPLES),
      .WIDTH(D_W)
  ) u_d_ram (
      .i_clk    (i_clk),
      .i_a_en   (a_en),
      .i_a_we   (a_we),
      .i_a_addr (a_addr),
      .i_a_wdata(a_wdata),
      .o_a_rdata(a_rdata),
      .i_b_en   (b_en),
      .i_b_we   (b_we),
      .i_b_addr (b_addr),
      .i_b_wdata(d_wr_data[1]),
      .o_b_rdata(b_rdata)
  );

  // ==========================================================================
  // Weight store and weight read register
  // ==========================================================================

  logic            fetch_pending_r;
  logic            fetch_wait_r;
  logic [CH_W-1:0] fetch_ch_r;
  logic [     3:0] fetch_tap_r;
  logic            host_rd;
  logic            rd_en;
  logic [CH_W-1:0] rd_ch;

  assign host_rd = fetch_pending_r && !batch_active && !pred_busy && !issue_rd_en;
  assign rd_en   = issue_rd_en || batch_rd_en || host_rd;
  assign rd_ch   = issue_rd_en ? issue_rd_ch : (batch_rd_en ? batch_rd_ch : fetch_ch_r);

  bk_xtalk_wstore #(
      .NUM_CH(NUM_CH),
      .LANES (LANES)
  ) u_wstore (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (cal_take),
      .i_rd_en   (rd_en),
      .i_rd_ch   (rd_ch),
      .o_rd_word (rd_word),
      .i_wr_en   (wr_en),
      .i_wr_ch   (wr_ch),
      .i_wr_group(wr_group),
      .i_wr_delta(wr_delta)
  );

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
        o_wdata       <= (int'(fetch_ch_r) < NUM_CH) ? rd_word[fetch_tap_r] : '0;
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
    $onehot0({issue_rd_en, batch_rd_en, host_rd}))
  else $error("two readers on the weight store port");

  batch_never_with_reference :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ref_take |-> !batch_active && !batch_pending_r)
  else $error("reference job accepted while the batch runs");

  d_ram_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    batch_active |-> d_wr_en == '0)
  else $error("stream wrote d while the batch reads it");

  batch_after_normalization :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    batch_start |-> !norm_busy && !energy_busy)
  else $error("batch started before the normalization");

  column_end_inside_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) col_end |-> col_open_r)
  else $error("column end without a reference job");

  // d written in this column before the batch reads it
  logic [NUM_CH*SAMPLES-1:0] d_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (ref_take && ref_first)) begin
      d_written_r <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (d_wr_en[h]) d_written_r[d_wr_addr[h]] <= 1'b1;
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_d_checks
    d_written_before_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      batch_active && d_rd_en[h] |-> d_written_r[d_rd_addr[h]])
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

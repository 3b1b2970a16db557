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
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input xtalk_ctx_t [NUM_CTX-1:0]             i_ctx,
    input logic       [NUM_CTX-1:0][NUM_CH-1:0] i_ctx_chan_en,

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

  // ==========================================================================
  // Column control
  // ==========================================================================

  logic        [  XT_R_W-1:0]               col_range;
  logic        [         2:0]               pre_log2;
  logic        [     KQ2_W:0]               kq2_twice;
  logic        [   KQ2_W+2:0]               kq2_eight;
  logic                                     dt_on;
  logic signed [        24:0]               dt_thr;
  logic                                     ref_ok;
  logic                                     ref_take;
  logic                                     col_end;
  logic                                     col_drop;
  logic                                     col_no_ref;
  logic        [  NUM_CH-1:0]               fired;
  xval_t                                    x            [XT_X_LEN];
  logic                                     energy_start;
  logic                                     energy_busy;
  logic                                     pred_busy;
  logic        [    MU_W-1:0]               mu;
  logic        [   EPS_W-1:0]               eps;
  logic                                     norm_busy;
  logic                                     batch_start;
  logic        [  NUM_CH-1:0]               adapt;
  logic                                     batch_active;
  logic                                     batch_done;
  logic                                     batch_rd_req;
  logic        [    CH_W-1:0]               batch_rd_ch;
  logic                                     batch_rd_en;
  logic                                     filt_valid;
  logic                                     filt_take;
  logic        [         1:0]               d_wr_en;
  logic        [         1:0][D_ADDR_W-1:0] d_wr_addr;
  logic        [         1:0][     D_W-1:0] d_wr_data;
  logic        [         1:0]               d_rd_en;
  logic        [         1:0][D_ADDR_W-1:0] d_rd_addr;
  logic        [         1:0][     D_W-1:0] d_rd_data;
  logic                                     a_en;
  logic                                     a_we;
  logic        [D_ADDR_W-1:0]               a_addr;
  logic        [     D_W-1:0]               a_wdata;
  logic        [     D_W-1:0]               a_rdata;
  logic                                     b_en;
  logic                                     b_we;
  logic        [D_ADDR_W-1:0]               b_addr;
  logic        [     D_W-1:0]               b_wdata;
  logic        [     D_W-1:0]               b_rdata;
  logic                                     issue_rd_en;
  logic        [    CH_W-1:0]               issue_rd_ch;
  logic                                     wstore_clear;
  logic                                     rd_en;
  logic        [    CH_W-1:0]               rd_ch;
  wword_t                                   rd_word;

  bk_xtalk_control #(
      .NUM_CH  (NUM_CH),
      .D_ADDR_W(D_ADDR_W)
  ) u_control (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ctx           (i_ctx),
      .i_ctx_chan_en   (i_ctx_chan_en),
      .i_beat_valid    (i_valid),
      .i_beat_ready    (o_ready),
      .i_beat          (i_beat),
      .o_range         (col_range),
      .o_pre_log2      (pre_log2),
      .o_kq2_twice     (kq2_twice),
      .o_kq2_eight     (kq2_eight),
      .o_dt_on         (dt_on),
      .o_dt_thr        (dt_thr),
      .o_ref_ok        (ref_ok),
      .i_ref_take      (ref_take),
      .i_col_end       (col_end),
      .i_col_drop      (col_drop),
      .i_col_no_ref    (col_no_ref),
      .i_fired         (fired),
      .o_x             (x),
      .o_energy_start  (energy_start),
      .i_energy_busy   (energy_busy),
      .i_pred_busy     (pred_busy),
      .o_mu            (mu),
      .o_eps           (eps),
      .i_norm_busy     (norm_busy),
      .o_batch_start   (batch_start),
      .o_adapt         (adapt),
      .i_batch_active  (batch_active),
      .i_batch_done    (batch_done),
      .i_batch_rd_req  (batch_rd_req),
      .i_batch_rd_ch   (batch_rd_ch),
      .o_batch_rd_en   (batch_rd_en),
      .i_filt_valid    (filt_valid),
      .i_filt_take     (filt_take),
      .i_d_wr_en       (d_wr_en),
      .i_d_wr_addr     (d_wr_addr),
      .i_d_wr_data     (d_wr_data),
      .i_d_rd_en       (d_rd_en),
      .i_d_rd_addr     (d_rd_addr),
      .o_d_rd_data     (d_rd_data),
      .o_ram_a_en      (a_en),
      .o_ram_a_we      (a_we),
      .o_ram_a_addr    (a_addr),
      .o_ram_a_wdata   (a_wdata),
      .i_ram_a_rdata   (a_rdata),
      .o_ram_b_en      (b_en),
      .o_ram_b_we      (b_we),
      .o_ram_b_addr    (b_addr),
      .o_ram_b_wdata   (b_wdata),
      .i_ram_b_rdata   (b_rdata),
      .i_issue_rd_en   (issue_rd_en),
      .i_issue_rd_ch   (issue_rd_ch),
      .o_wstore_clear  (wstore_clear),
      .o_wstore_rd_en  (rd_en),
      .o_wstore_rd_ch  (rd_ch),
      .i_wstore_rd_word(rd_word),
      .i_cal           (i_cal),
      .i_cal_cols      (i_cal_cols),
      .o_cal_pending   (o_cal_pending),
      .o_calibrated    (o_calibrated),
      .o_cal_busy      (o_cal_busy),
      .o_cal_done      (o_cal_done),
      .i_wsel_write    (i_wsel_write),
      .i_wsel_ch       (i_wsel_ch),
      .i_wsel_tap      (i_wsel_tap),
      .o_wdata         (o_wdata),
      .o_wdata_valid   (o_wdata_valid),
      .o_busy          (o_busy)
  );

  // ==========================================================================
  // Stream
  // ==========================================================================

  logic               pred_start;
  logic    [CH_W-1:0] pred_ch;
  logic               y_ready;
  lambda_t            y          [SAMPLES];

  bk_xtalk_stream #(
      .NUM_CH  (NUM_CH),
      .D_ADDR_W(D_ADDR_W)
  ) u_stream (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_range     (col_range),
      .i_pre_log2  (pre_log2),
      .i_kq2_twice (kq2_twice),
      .i_kq2_eight (kq2_eight),
      .i_dt_on     (dt_on),
      .i_dt_thr    (dt_thr),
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
  // MAC beats
  // ==========================================================================

  logic                   energy_done;
  logic    [ENERGY_W-1:0] energy      [SAMPLES];
  sample_t                filt_sample;
  logic    [    CH_W-1:0] filt_ch;
  logic                   upd_valid;
  sample_t                upd_sample;
  weight_t                upd_step;
  logic                   upd_beat;
  group_t                 upd_group;
  logic                   upd_take;

  bk_xtalk_issue #(
      .LANES(LANES)
  ) u_issue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_range       (col_range),
      .i_x           (x),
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

  logic [Q_W-1:0] quot [SAMPLES];
  logic [Z_W-1:0] shift[SAMPLES];

  bk_xtalk_norm u_norm (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (energy_done),
      .i_range (col_range),
      .i_mu    (mu),
      .i_eps   (eps),
      .i_energy(energy),
      .o_busy  (norm_busy),
      .o_quot  (quot),
      .o_shift (shift)
  );

  // ==========================================================================
  // Adaptation batch
  // ==========================================================================

  logic                                   wr_en;
  logic        [   CH_W-1:0]              wr_ch;
  group_t                                 wr_group;
  logic signed [LANES/2-1:0][DELTA_W-1:0] wr_delta;

  bk_xtalk_batch #(
      .NUM_CH  (NUM_CH),
      .LANES   (LANES),
      .MAC_LAT (MAC_LAT),
      .D_ADDR_W(D_ADDR_W)
  ) u_batch (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (batch_start),
      .i_adapt      (adapt),
      .i_range      (col_range),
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

  // ==========================================================================
  // Stored d values
  // ==========================================================================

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
      .i_b_wdata(b_wdata),
      .o_b_rdata(b_rdata)
  );

  // ==========================================================================
  // Weight store
  // ==========================================================================

  bk_xtalk_wstore #(
      .NUM_CH(NUM_CH),
      .LANES (LANES)
  ) u_wstore (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (wstore_clear),
      .i_rd_en   (rd_en),
      .i_rd_ch   (rd_ch),
      .o_rd_word (rd_word),
      .i_wr_en   (wr_en),
      .i_wr_ch   (wr_ch),
      .i_wr_group(wr_group),
      .i_wr_delta(wr_delta)
  );

endmodule

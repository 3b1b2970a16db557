// ============================================================================
// bk_dtof_core.sv : histogramming and ranging core shared by both variants
// ============================================================================

module bk_dtof_core
  import bk_pkg::*;
  import bk_mac_pkg::*;
#(
    parameter int NUM_CH    = 32,
    parameter int MAC_LANES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // TDC ports
    input logic    [NUM_CH-1:0] i_tdc_valid,
    input tstamp_t [NUM_CH-1:0] i_tdc_time,
    input logic                 i_ref_valid,
    input tstamp_t              i_ref_time,

    // laser
    output logic             o_laser_trig,
    output logic [COL_W-1:0] o_column,

    // register bus
    input  logic                  i_reg_req,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [          31:0] i_reg_wdata,
    input  logic [           3:0] i_reg_strb,
    output logic [          31:0] o_reg_rdata,
    output logic                  o_reg_err,

    // record stream
    output logic        o_rec_tvalid,
    input  logic        i_rec_tready,
    output logic [63:0] o_rec_tdata,
    output logic        o_rec_tlast,

    // bank-read tap for the histogram export
    output logic     o_tap_valid,
    output rd_beat_t o_tap_beat,

    output logic o_irq
);

  localparam int ENG_CH = NUM_CH / NUM_ENG;

  // ==========================================================================
  // Host side
  // ==========================================================================

  ctx_t        [NUM_CTX-1:0]             ctx;
  chan_cfg_t   [NUM_CTX-1:0][NUM_CH-1:0] chan_ctx;
  logic        [  CTX_W-1:0]             ctx_cur;
  logic        [NUM_CTX-1:0]             ctx_busy;
  logic        [NUM_CTX-1:0]             seq_ctx_busy;
  logic                                  col_boundary;

  logic                                  seq_enable;
  logic                                  seq_stop;
  logic                                  seq_abort;
  logic                                  dither_en;
  logic        [       15:0]             dither_seed;
  seq_state_e                            seq_state;
  logic        [CNT32_W-1:0]             idle_cycles;
  logic                                  overrun;
  logic                                  stopped;
  logic                                  port_err;
  logic                                  lost_valid;
  logic        [        1:0]             lost_count;

  logic                                  rec_valid;
  rec_kind_e                             rec_kind;
  logic        [       63:0]             rec_data;

  logic        [        5:0]             cnt_sel;
  logic                                  cnt_clear;
  logic        [CNT32_W-1:0]             cnt_order;
  logic        [CNT32_W-1:0]             cnt_port;
  logic        [CNT32_W-1:0]             cnt_offered;
  logic        [CNT32_W-1:0]             cnt_accepted;
  logic        [CNT32_W-1:0]             cnt_trunc;
  logic        [CNT32_W-1:0]             cnt_notkept;

  logic        [        1:0]             bank_clear;

  logic                                  xt_cal;
  logic        [  CAL_W-1:0]             xt_cal_cols;
  logic                                  xt_cal_pending;
  logic                                  xt_calibrated;
  logic                                  xt_cal_busy;
  logic                                  xt_cal_done;
  logic                                  xt_wsel_write;
  logic        [   CH_W-1:0]             xt_wsel_ch;
  logic        [        3:0]             xt_wsel_tap;
  logic signed [    W_W-1:0]             xt_wdata;
  logic                                  xt_wdata_valid;

  bk_host #(
      .NUM_CH(NUM_CH)
  ) u_host (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (i_reg_req),
      .i_reg_write   (i_reg_write),
      .i_reg_addr    (i_reg_addr),
      .i_reg_wdata   (i_reg_wdata),
      .i_reg_strb    (i_reg_strb),
      .o_reg_rdata   (o_reg_rdata),
      .o_reg_err     (o_reg_err),
      .o_rec_tvalid  (o_rec_tvalid),
      .i_rec_tready  (i_rec_tready),
      .o_rec_tdata   (o_rec_tdata),
      .o_rec_tlast   (o_rec_tlast),
      .o_irq         (o_irq),
      .o_ctx         (ctx),
      .o_chan_ctx    (chan_ctx),
      .o_ctx_cur     (ctx_cur),
      .i_col_boundary(col_boundary),
      .i_ctx_busy    (ctx_busy),
      .o_enable      (seq_enable),
      .o_stop        (seq_stop),
      .o_abort       (seq_abort),
      .o_dither_en   (dither_en),
      .o_dither_seed (dither_seed),
      .i_seq_state   (seq_state),
      .i_bank_clear  (bank_clear),
      .i_idle_cycles (idle_cycles),
      .i_overrun     (overrun),
      .i_stopped     (stopped),
      .i_port_err    (port_err),
      .i_rec_valid   (rec_valid),
      .i_rec_kind    (rec_kind),
      .i_rec_data    (rec_data),
      .i_lost_valid  (lost_valid),
      .i_lost_count  (lost_count),
      .o_cnt_sel     (cnt_sel),
      .o_cnt_clear   (cnt_clear),
      .i_cnt_offered (cnt_offered),
      .i_cnt_accepted(cnt_accepted),
      .i_cnt_trunc   (cnt_trunc),
      .i_cnt_notkept (cnt_notkept),
      .i_cnt_order   (cnt_order),
      .i_cnt_port    (cnt_port),
      .o_cal         (xt_cal),
      .o_cal_cols    (xt_cal_cols),
      .i_cal_pending (xt_cal_pending),
      .i_calibrated  (xt_calibrated),
      .i_cal_busy    (xt_cal_busy),
      .i_cal_done    (xt_cal_done),
      .o_wsel_write  (xt_wsel_write),
      .o_wsel_ch     (xt_wsel_ch),
      .o_wsel_tap    (xt_wsel_tap),
      .i_wdata       (xt_wdata),
      .i_wdata_valid (xt_wdata_valid)
  );

  // ==========================================================================
  // Context views
  // ==========================================================================

  ingress_ctx_t  [NUM_CTX-1:0]             ingress_ctx;
  ingress_chan_t [NUM_CTX-1:0][NUM_CH-1:0] ingress_chan;
  admit_ctx_t    [NUM_CTX-1:0]             admit_ctx;
  seq_ctx_t      [NUM_CTX-1:0]             seq_ctx;
  dsp_ctx_t      [NUM_CTX-1:0]             dsp_ctx;
  pileup_ctx_t   [NUM_CTX-1:0]             pileup_ctx;
  pileup_chan_t  [NUM_CTX-1:0][NUM_CH-1:0] pileup_chan;
  xtalk_ctx_t    [NUM_CTX-1:0]             xtalk_ctx;
  mfilt_ctx_t    [NUM_CTX-1:0]             mfilt_ctx;
  peak_ctx_t     [NUM_CTX-1:0]             peak_ctx;
  range_ctx_t    [NUM_CTX-1:0]             range_ctx;
  range_chan_t   [NUM_CTX-1:0][NUM_CH-1:0] range_chan;
  logic          [NUM_CTX-1:0][NUM_CH-1:0] chan_en;

  always_comb begin
    for (int s = 0; s < NUM_CTX; s++) begin
      ingress_ctx[s] = ingress_ctx_of(ctx[s]);
      admit_ctx[s]   = admit_ctx_of(ctx[s]);
      seq_ctx[s]     = seq_ctx_of(ctx[s]);
      dsp_ctx[s]     = dsp_ctx_of(ctx[s]);
      pileup_ctx[s]  = pileup_ctx_of(ctx[s]);
      xtalk_ctx[s]   = xtalk_ctx_of(ctx[s]);
      mfilt_ctx[s]   = mfilt_ctx_of(ctx[s]);
      peak_ctx[s]    = peak_ctx_of(ctx[s]);
      range_ctx[s]   = range_ctx_of(ctx[s]);

      for (int c = 0; c < NUM_CH; c++) begin
        ingress_chan[s][c] = ingress_chan_of(chan_ctx[s][c]);
        pileup_chan[s][c]  = pileup_chan_of(chan_ctx[s][c]);
        range_chan[s][c]   = range_chan_of(chan_ctx[s][c]);
        chan_en[s][c]      = chan_ctx[s][c].enable;
      end
    end
  end

  // ==========================================================================
  // Shot sequencer
  // ==========================================================================

  logic      init_done;
  logic      dsp_col_done;
  logic      seq_shot_start;
  shot_t     seq_shot;
  logic      acq_bank;
  logic      col_done;
  col_info_t col_info;

  bk_shot_seq u_seq (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (seq_enable),
      .i_stop        (seq_stop),
      .i_abort       (seq_abort),
      .i_dither_en   (dither_en),
      .i_dither_seed (dither_seed),
      .i_ctx         (seq_ctx),
      .i_ctx_cur     (ctx_cur),
      .o_ctx_busy    (seq_ctx_busy),
      .o_col_boundary(col_boundary),
      .i_init_done   (init_done),
      .i_bank_clear  (bank_clear),
      .o_laser_trig  (o_laser_trig),
      .o_column      (o_column),
      .o_shot_start  (seq_shot_start),
      .o_shot        (seq_shot),
      .o_acq_bank    (acq_bank),
      .o_col_done    (col_done),
      .o_col_info    (col_info),
      .o_state       (seq_state),
      .o_idle_cycles (idle_cycles),
      .o_overrun     (overrun),
      .o_stopped     (stopped),
      .o_lost_valid  (lost_valid),
      .o_lost_count  (lost_count)
  );

  assign dsp_col_done = col_done;

  // zoom plans and reference windows, per bank
  zplan_t   [       1:0][  NUM_CH-1:0] zoom_plan;
  logic     [       1:0][REF_ZS_W-1:0] ref_zs;

  // ==========================================================================
  // Ingress
  // ==========================================================================

  logic                                ing_shot_start;
  shot_t                               ing_shot;
  logic     [NUM_CH-1:0]               offer_valid;
  offer_t   [NUM_CH-1:0]               offer;
  logic     [NUM_CH-1:0]               entry_valid;
  entry_t   [NUM_CH-1:0]               entry;
  logic                                ref_upd_valid;
  ref_upd_t                            ref_upd;
  logic     [       1:0]               ing_pending;

  bk_ingress #(
      .NUM_CH(NUM_CH)
  ) u_ingress (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tdc_valid  (i_tdc_valid),
      .i_tdc_time   (i_tdc_time),
      .i_ref_valid  (i_ref_valid),
      .i_ref_time   (i_ref_time),
      .i_shot_start (seq_shot_start),
      .i_shot       (seq_shot),
      .i_ctx        (ingress_ctx),
      .i_chan_ctx   (ingress_chan),
      .i_plan       (zoom_plan),
      .i_ref_zs     (ref_zs),
      .o_shot_start (ing_shot_start),
      .o_shot       (ing_shot),
      .o_offer_valid(offer_valid),
      .o_offer      (offer),
      .o_entry_valid(entry_valid),
      .o_entry      (entry),
      .o_ref_valid  (ref_upd_valid),
      .o_ref_upd    (ref_upd),
      .o_pending    (ing_pending),
      .i_cnt_sel    (cnt_sel),
      .i_cnt_clear  (cnt_clear),
      .o_cnt_order  (cnt_order),
      .o_cnt_port   (cnt_port),
      .o_port_err   (port_err)
  );

  // ==========================================================================
  // Admission and histogram engines
  // ==========================================================================

  logic   [ NUM_ENG-1:0][        1:0] eng_released;
  logic   [ NUM_ENG-1:0][        1:0] eng_cleared;
  logic   [ NUM_ENG-1:0]              eng_init_done;
  logic   [ NUM_ENG-1:0][        1:0] eng_admit_pending;
  logic   [ NUM_ENG-1:0][        1:0] eng_pending;
  logic   [ NUM_ENG-1:0][CNT32_W-1:0] eng_cnt_offered;
  logic   [ NUM_ENG-1:0][CNT32_W-1:0] eng_cnt_accepted;
  logic   [ NUM_ENG-1:0][CNT32_W-1:0] eng_cnt_trunc;
  logic   [ NUM_ENG-1:0][CNT32_W-1:0] eng_cnt_notkept;

  logic   [ NUM_ENG-1:0]              rd_req_valid;
  logic                               rd_bank;
  logic   [ENG_CH_W-1:0]              rd_ch;
  logic   [  PAIR_W-1:0]              rd_pair;
  logic   [ NUM_ENG-1:0]              rd_valid;
  count_t [ NUM_ENG-1:0][        1:0] rd_hist;
  count_t [ NUM_ENG-1:0][        1:0] rd_trunc;
  logic   [         1:0]              bank_done;

  for (genvar e = 0; e < NUM_ENG; e++) begin : g_engine
    logic  upd_valid;
    hupd_t upd;
    logic  tr_valid;
    hupd_t tr;

    bk_admit #(
        .ENG_CH (ENG_CH),
        .CH_BASE(e * ENG_CH)
    ) u_admit (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_ctx         (admit_ctx),
        .i_shot_start  (ing_shot_start),
        .i_shot        (ing_shot),
        .i_offer_valid (offer_valid[e*ENG_CH+:ENG_CH]),
        .i_offer       (offer[e*ENG_CH+:ENG_CH]),
        .i_entry_valid (entry_valid[e*ENG_CH+:ENG_CH]),
        .i_entry       (entry[e*ENG_CH+:ENG_CH]),
        .o_upd_valid   (upd_valid),
        .o_upd         (upd),
        .o_tr_valid    (tr_valid),
        .o_tr          (tr),
        .o_pending     (eng_admit_pending[e]),
        .i_cnt_sel     (cnt_sel),
        .i_cnt_clear   (cnt_clear),
        .o_cnt_offered (eng_cnt_offered[e]),
        .o_cnt_accepted(eng_cnt_accepted[e]),
        .o_cnt_trunc   (eng_cnt_trunc[e]),
        .o_cnt_notkept (eng_cnt_notkept[e])
    );

    bk_hist #(
        .ENG_CH(ENG_CH)
    ) u_hist (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_acq_bank (acq_bank),
        .i_upd_valid(upd_valid),
        .i_upd      (upd),
        .i_tr_valid (tr_valid),
        .i_tr       (tr),
        .i_pending  (eng_pending[e]),
        .o_released (eng_released[e]),
        .i_bank_done(bank_done),
        .o_cleared  (eng_cleared[e]),
        .o_init_done(eng_init_done[e]),
        .i_rd_valid (rd_req_valid[e]),
        .i_rd_bank  (rd_bank),
        .i_rd_ch    (rd_ch),
        .i_rd_pair  (rd_pair),
        .o_rd_valid (rd_valid[e]),
        .o_rd_hist  (rd_hist[e]),
        .o_rd_trunc (rd_trunc[e])
    );
  end

  // ==========================================================================
  // Reference histogram
  // ==========================================================================

  logic   [           1:0] ref_released;
  logic   [           1:0] ref_cleared;
  logic   [           1:0] released;
  logic                    ref_rd_req;
  logic                    ref_rd_bank;
  logic   [REF_PAIR_W-1:0] ref_rd_pair;
  logic                    ref_rd_valid;
  count_t [           1:0] ref_rd_hist;

  bk_ref_hist u_ref_hist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_acq_bank (acq_bank),
      .i_upd_valid(ref_upd_valid),
      .i_upd      (ref_upd),
      .i_pending  (ing_pending),
      .o_released (ref_released),
      .i_bank_done(bank_done),
      .o_cleared  (ref_cleared),
      .i_rd_valid (ref_rd_req),
      .i_rd_bank  (ref_rd_bank),
      .i_rd_pair  (ref_rd_pair),
      .o_rd_valid (ref_rd_valid),
      .o_rd_hist  (ref_rd_hist)
  );

  // ==========================================================================
  // DSP path
  // ==========================================================================

  logic      rd_beat_valid;
  logic      rd_beat_ready;
  rd_beat_t  rd_beat;
  logic      lam_valid;
  logic      lam_ready;
  lam_beat_t lam_beat;
  logic      dsp_busy;
  logic      t0_valid;
  t0_stats_t t0_stats;

  bk_dsp_sched #(
      .NUM_CH(NUM_CH)
  ) u_dsp (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (dsp_ctx),
      .i_abort       (seq_abort),
      .i_col_done    (dsp_col_done),
      .i_col_info    (col_info),
      .i_released    (released),
      .o_bank_done   (bank_done),
      .o_rd_valid    (rd_req_valid),
      .o_rd_bank     (rd_bank),
      .o_rd_ch       (rd_ch),
      .o_rd_pair     (rd_pair),
      .i_rd_valid    (rd_valid),
      .i_rd_hist     (rd_hist),
      .i_rd_trunc    (rd_trunc),
      .o_ref_rd_valid(ref_rd_req),
      .o_ref_rd_bank (ref_rd_bank),
      .o_ref_rd_pair (ref_rd_pair),
      .i_ref_rd_valid(ref_rd_valid),
      .i_ref_rd_hist (ref_rd_hist),
      .o_valid       (rd_beat_valid),
      .i_ready       (rd_beat_ready),
      .o_beat        (rd_beat),
      .o_busy        (dsp_busy),
      .o_ref_zs      (ref_zs),
      .o_t0_valid    (t0_valid),
      .o_t0          (t0_stats)
  );

  bk_host_taps u_taps (
      .i_eng_offered (eng_cnt_offered),
      .i_eng_accepted(eng_cnt_accepted),
      .i_eng_trunc   (eng_cnt_trunc),
      .i_eng_notkept (eng_cnt_notkept),
      .o_offered     (cnt_offered),
      .o_accepted    (cnt_accepted),
      .o_trunc       (cnt_trunc),
      .o_notkept     (cnt_notkept),
      .i_rd_valid    (rd_beat_valid),
      .i_rd_ready    (rd_beat_ready),
      .o_tap_valid   (o_tap_valid)
  );

  assign o_tap_beat = rd_beat;

  bk_pileup #(
      .NUM_CH(NUM_CH)
  ) u_pileup (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ctx     (pileup_ctx),
      .i_chan_ctx(pileup_chan),
      .i_valid   (rd_beat_valid),
      .o_ready   (rd_beat_ready),
      .i_beat    (rd_beat),
      .o_valid   (lam_valid),
      .i_ready   (lam_ready),
      .o_beat    (lam_beat)
  );

  // ==========================================================================
  // Crosstalk canceller, matched filter and MAC array
  // ==========================================================================

  logic                                                    xt_valid;
  logic                                                    xt_ready;
  xt_beat_t                                                xt_beat;
  logic                                                    xt_busy;
  logic                                                    mf_valid;
  logic                                                    mf_ready;
  mf_beat_t                                                mf_beat;

  logic        [          1:0]                             mac_req_valid;
  logic        [          1:0]                             mac_req_ready;
  mac_ctl_t    [          1:0]                             mac_req_ctl;
  logic signed [          1:0][MAC_LANES-1:0][MAC_A_W-1:0] mac_req_a;
  logic signed [          1:0][MAC_LANES-1:0][MAC_A_W-1:0] mac_req_b;
  logic        [          1:0][          1:0]              mac_res_valid;
  logic        [MAC_TAG_W-1:0]                             mac_res_tag;
  logic signed [MAC_LANES-1:0][MAC_ACC_W-1:0]              mac_res_lane;
  logic signed [          1:0][MAC_SUM_W-1:0]              mac_res_sum;

  bk_xtalk #(
      .NUM_CH (NUM_CH),
      .LANES  (MAC_LANES),
      .MAC_LAT(MAC_LAT)
  ) u_xtalk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (xtalk_ctx),
      .i_ctx_chan_en(chan_en),
      .i_valid      (lam_valid),
      .o_ready      (lam_ready),
      .i_beat       (lam_beat),
      .o_valid      (xt_valid),
      .i_ready      (xt_ready),
      .o_beat       (xt_beat),
      .o_mac_valid  (mac_req_valid[1]),
      .i_mac_ready  (mac_req_ready[1]),
      .o_mac_ctl    (mac_req_ctl[1]),
      .o_mac_a      (mac_req_a[1]),
      .o_mac_b      (mac_req_b[1]),
      .i_mac_valid  (mac_res_valid[1]),
      .i_mac_tag    (mac_res_tag),
      .i_mac_lane   (mac_res_lane),
      .i_mac_sum    (mac_res_sum),
      .i_cal        (xt_cal),
      .i_cal_cols   (xt_cal_cols),
      .o_cal_pending(xt_cal_pending),
      .o_calibrated (xt_calibrated),
      .o_cal_busy   (xt_cal_busy),
      .o_cal_done   (xt_cal_done),
      .i_wsel_write (xt_wsel_write),
      .i_wsel_ch    (xt_wsel_ch),
      .i_wsel_tap   (xt_wsel_tap),
      .o_wdata      (xt_wdata),
      .o_wdata_valid(xt_wdata_valid),
      .o_busy       (xt_busy)
  );

  bk_mfilt #(
      .LANES(MAC_LANES)
  ) u_mfilt (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ctx      (mfilt_ctx),
      .i_valid    (xt_valid),
      .o_ready    (xt_ready),
      .i_beat     (xt_beat),
      .o_valid    (mf_valid),
      .i_ready    (mf_ready),
      .o_beat     (mf_beat),
      .o_mac_valid(mac_req_valid[0]),
      .i_mac_ready(mac_req_ready[0]),
      .o_mac_ctl  (mac_req_ctl[0]),
      .o_mac_a    (mac_req_a[0]),
      .o_mac_b    (mac_req_b[0]),
      .i_mac_valid(mac_res_valid[0]),
      .i_mac_tag  (mac_res_tag),
      .i_mac_sum  (mac_res_sum)
  );

  bk_mac_arb #(
      .LANES(MAC_LANES)
  ) u_mac (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(mac_req_valid),
      .o_ready(mac_req_ready),
      .i_ctl  (mac_req_ctl),
      .i_a    (mac_req_a),
      .i_b    (mac_req_b),
      .o_valid(mac_res_valid),
      .o_tag  (mac_res_tag),
      .o_lane (mac_res_lane),
      .o_sum  (mac_res_sum)
  );

  // ==========================================================================
  // Periods in flight and drops after an abort
  // ==========================================================================

  logic flight_close;
  logic flight_abort;
  logic peak_drop;

  bk_period_track u_period (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_col_done     (dsp_col_done),
      .i_col_info     (col_info),
      .i_per_done     (flight_close),
      .i_abort        (seq_abort),
      .o_flight_abort (flight_abort),
      .i_lam_valid    (lam_valid),
      .i_lam_ready    (lam_ready),
      .i_lam_kind     (lam_beat.job.kind),
      .i_lam_ctx      (lam_beat.job.ctx),
      .i_xt_busy      (xt_busy),
      .i_seq_ctx_busy (seq_ctx_busy),
      .o_ctx_busy     (ctx_busy),
      .i_eng_released (eng_released),
      .i_ref_released (ref_released),
      .i_eng_cleared  (eng_cleared),
      .i_ref_cleared  (ref_cleared),
      .i_eng_init_done(eng_init_done),
      .i_admit_pending(eng_admit_pending),
      .i_ing_pending  (ing_pending),
      .o_eng_pending  (eng_pending),
      .o_released     (released),
      .o_bank_clear   (bank_clear),
      .o_init_done    (init_done)
  );

  logic     item_valid;
  logic     item_ready;
  pk_item_t item;
  logic     item_drop;
  logic     item_double_talk;

  bk_abort_drop u_abort_drop (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flight_abort    (flight_abort),
      .i_beat_valid      (mf_valid),
      .i_beat_ready      (mf_ready),
      .i_beat_drop       (mf_beat.job.drop),
      .i_beat_last       (mf_beat.last),
      .o_beat_drop       (peak_drop),
      .i_item_valid      (item_valid),
      .i_item_ready      (item_ready),
      .i_item_kind       (item.kind),
      .i_item_drop       (item.job.drop),
      .i_item_double_talk(item.double_talk),
      .o_item_drop       (item_drop),
      .o_item_double_talk(item_double_talk)
  );

  // the beat and item with the drop flags of the abort
  mf_beat_t peak_beat;
  pk_item_t range_item;

  always_comb begin
    peak_beat              = mf_beat;
    peak_beat.job.drop     = peak_drop;
    range_item             = item;
    range_item.job.drop    = item_drop;
    range_item.double_talk = item_double_talk;
  end

  // ==========================================================================
  // Peak detector, zoom planner and range estimator
  // ==========================================================================

  bk_peak #(
      .NUM_CH(NUM_CH)
  ) u_peak (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ctx        (peak_ctx),
      .i_ctx_chan_en(chan_en),
      .i_valid      (mf_valid),
      .o_ready      (mf_ready),
      .i_beat       (peak_beat),
      .o_plan       (zoom_plan),
      .o_item_valid (item_valid),
      .i_item_ready (item_ready),
      .o_item       (item)
  );

  bk_range #(
      .NUM_CH(NUM_CH)
  ) u_range (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ctx       (range_ctx),
      .i_chan_ctx  (range_chan),
      .i_item_valid(item_valid),
      .o_item_ready(item_ready),
      .i_item      (range_item),
      .i_t0_valid  (t0_valid),
      .i_t0        (t0_stats),
      .o_rec_valid (rec_valid),
      .o_rec_kind  (rec_kind),
      .o_rec_data  (rec_data),
      .o_per_done  (flight_close)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (NUM_CH % NUM_ENG == 0 && ENG_CH <= ENG_CH_MAX && NUM_CH <= NUM_CH_MAX)
    else $fatal(1, "unsupported channel count %0d", NUM_CH);

    // Fewer lanes than channels stretch the filter past the column budget.
    assert (MAC_LANES >= NUM_CH)
    else $fatal(1, "%0d MAC lanes cannot serve %0d channels", MAC_LANES, NUM_CH);
  end

  // reads only from a released bank
  a_read_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |rd_req_valid |-> released[rd_bank]);

  // A slot named by a beat or item between the bank reader and the range
  // estimator, by a period in flight or by the canceller's batch is busy,
  // and no commit rewrites it, also after the bank of its period is cleared.
  // The canceller's slot is taken from its own column register, so that the
  // check does not rest on the copy that the hold is built from.
  logic [NUM_CTX-1:0] check_read;

  always_comb begin
    check_read = u_period.flight_ctxs | u_period.xt_ctxs;
    if (xt_busy || u_xtalk.u_control.col_open_r) begin
      check_read[u_xtalk.u_control.col_ctx_r] = 1'b1;
    end
    if (rd_beat_valid) begin
      check_read[rd_beat.job.ctx] = 1'b1;
    end
    if (lam_valid) begin
      check_read[lam_beat.job.ctx] = 1'b1;
    end
    if (xt_valid) begin
      check_read[xt_beat.job.ctx] = 1'b1;
    end
    if (mf_valid) begin
      check_read[mf_beat.job.ctx] = 1'b1;
    end
    if (item_valid) begin
      check_read[item.job.ctx] = 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_CTX; s++) begin : g_check_slot
    a_read_slot_busy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) check_read[s] |-> ctx_busy[s]);

    a_read_slot_kept :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) check_read[s] |=> $stable(
        ctx[s]
    ) && $stable(
        chan_ctx[s]
    ));
  end

  // no trigger before the init clear is done
  a_trigger_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_laser_trig |-> init_done);
`endif

endmodule

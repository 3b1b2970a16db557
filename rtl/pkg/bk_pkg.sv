// ============================================================================
// bk_pkg.sv : shared widths, types and register encodings
// ============================================================================

package bk_pkg;

  // constants and fields aligned by hand
  // verilog_format: off

  // ==========================================================================
  // Channel organisation
  // ==========================================================================

  localparam int NUM_CH_MAX = 32;
  localparam int CH_W       = 5;
  localparam int NUM_ENG    = 2;
  localparam int ENG_CH_MAX = 16;
  localparam int ENG_CH_W   = 4;
  localparam int NUM_CTX    = 4;
  localparam int CTX_W      = 2;
  localparam int COL_W      = 6;
  localparam int COLS_MAX   = 64;

  // ==========================================================================
  // Time base
  // ==========================================================================

  localparam int TS_W           = 16;   // TDC timestamp, 125 ps LSB
  localparam int LSB_PER_CYCLE  = 125;
  localparam int CBIN_SHIFT     = 4;    // coarse bin, 16 LSB
  localparam int ZBIN_SHIFT     = 1;    // zoom bin, 2 LSB
  localparam int SLOTS_PER_SHOT = 112;
  localparam int DITHER_W       = 3;
  localparam int MIN_SHOT_CYC   = 112;

  // ==========================================================================
  // Histogram layouts
  // ==========================================================================

  localparam int PRE_BINS       = 64;
  localparam int RANGE_BINS     = 704;
  localparam int COARSE_BINS    = 768;
  localparam int ZOOM_WINDOWS   = 3;
  localparam int ZOOM_BINS      = 32;
  localparam int CBIN_W         = 10;
  localparam int HBIN_W         = 10;

  // event layout, per channel
  localparam int EV_COARSE_BASE = 0;
  localparam int EV_ZOOM_BASE   = 768;
  localparam int EV_BINS_PER_CH = 864;

  // truncation layout, per channel
  localparam int TR_COARSE_BASE = 0;
  localparam int TR_ZOOM_BASE   = 768;
  localparam int TR_SPAN_BASE   = 864;
  localparam int TR_GATE_BASE   = 896;
  localparam int TR_ZENTRY_BASE = 928;
  localparam int TR_BINS_PER_CH = 1024;
  localparam int ENTRY_SLOTS    = 32;

  // zoom windows, positions in zoom bins from the start of range bin 0
  localparam int ZPOS_W         = 13;
  localparam int ZPOS_MAX       = 5600;  // last window start
  localparam int ZOOM_PAIRS     = 48;    // zoom bins of a channel, in pairs

  // reference histogram
  localparam int REF_COARSE_BINS = 64;
  localparam int REF_ZOOM_BASE   = 64;
  localparam int REF_BINS        = 96;
  localparam int REF_BIN_W       = 7;
  localparam int REF_ZS_W        = 10;  // reference window start, LSB
  localparam int REF_ZS_MAX      = 960;

  // DSP read addressing, two bins per pair
  localparam int PAIR_W          = 9;
  localparam int REF_PAIR_W      = 6;
  localparam int EV_PAIRS_PER_CH = 432;
  localparam int TR_PAIRS_PER_CH = 512;
  localparam int HIST_RD_LAT     = 2;   // read request to o_rd_valid
  localparam int RELEASE_WAIT    = 4;   // cycles after a boundary before o_released is sampled

  // ==========================================================================
  // Counts and budgets
  // ==========================================================================

  localparam int COUNT_W      = 12;
  localparam int COUNT_MAX    = 4095;
  localparam int SHOTS_W      = 12;
  localparam int G_W          = 3;
  localparam int G_MAX        = 4;
  localparam int G_DEFAULT    = 4;
  localparam int CAP          = 16;
  localparam int FIFO_DEPTH   = 8;
  localparam int QUANTUM_W    = 4;
  localparam int DEAD_W       = 10;
  localparam int DEAD_MAX     = 512;
  localparam int DEAD_DEFAULT = 512;
  localparam int CNT32_W      = 32;

  // ==========================================================================
  // DSP number formats
  // ==========================================================================

  localparam int LAMBDA_W    = 16;  // signed Q4.11
  localparam int LAMBDA_FRAC = 11;
  localparam int AMB_W       = 22;  // unsigned sum of up to 64 lambda values
  localparam int LIVE_W      = 12;
  localparam int K_W         = 8;   // unsigned Q4.4
  localparam int RADIUS_W    = 4;

  // matched filter and MAC array
  localparam int TAPS        = 16;
  localparam int TAP_W       = 16;  // signed Q2.14
  localparam int TAP_FRAC    = 14;
  localparam int TAP_CENTER  = 7;
  localparam int MF_W        = 24;  // signed, lambda units Q12.11
  localparam int BASE_W      = 16;  // unsigned Q5.11, variance base
  localparam int S2_W        = 21;  // unsigned Q7.14, template energy
  localparam int MAC_A_W     = 16;
  localparam int MAC_P_W     = 32;
  localparam int MAC_GUARD   = 4;
  localparam int MAC_ACC_W   = MAC_P_W + MAC_GUARD;
  localparam int MAC_TAG_W   = 16;

  // one beat of a MAC client, per half of the array
  typedef struct packed {
    logic [1:0]           first;  // clear the half's accumulators
    logic [1:0]           last;   // the half's result leaves with this beat
    logic [MAC_TAG_W-1:0] tag;    // returned with the result
  } mac_ctl_t;

  // crosstalk canceller
  localparam int XT_R_MAX    = 32;
  localparam int XT_R_W      = 6;
  localparam int XT_X_MIN    = -(TAPS - 1);  // first regressor index
  localparam int XT_X_LEN    = XT_R_MAX + TAPS - 1;
  localparam int W_W         = 16;  // signed Q1.14 weight
  localparam int W_FRAC      = 14;
  localparam int MU_W        = 16;  // unsigned Q1.15
  localparam int EPS_W       = 16;  // unsigned, lambda^2 in 2^-14 units
  localparam int DT_W        = 8;   // unsigned Q4.4
  localparam int HOLD_W      = 4;
  localparam int ALIGN_W     = 6;
  localparam int CAL_W       = 8;

  typedef logic [TS_W-1:0]       tstamp_t;
  typedef logic [HBIN_W-1:0]     hbin_t;
  typedef logic [COUNT_W-1:0]    count_t;
  typedef logic [LIVE_W-1:0]     live_t;
  typedef logic signed [LAMBDA_W-1:0] lambda_t;
  typedef logic [AMB_W-1:0]      amb_t;

  // ==========================================================================
  // Column context
  // ==========================================================================

  typedef struct packed {
    logic signed [15:0] offset;  // 1/16 LSB subtracted from the range
    logic [9:0] skew;        // LSB subtracted from the timestamp
    logic [9:0] gate_start;  // first range bin of the range gate
    logic [9:0] gate_end;    // last range bin, inclusive
    logic       enable;
  } chan_cfg_t;

  typedef logic signed [TAP_W-1:0] tap_t;

  localparam int WALK_ENTRIES = 16;
  typedef logic signed [15:0] walk_t;  // 1/16 LSB

  // The per-channel part of a context is a separate array sized by the
  // channel count of the build (chan_cfg_t [NUM_CTX-1:0][NUM_CH-1:0]).
  typedef struct packed {
    logic [SHOTS_W-1:0]   shots_coarse;  // 1..4095
    logic [SHOTS_W-1:0]   shots_zoom;    // 1..4095
    logic [6:0]           columns;       // 1..64
    logic [G_W-1:0]       g;             // 0..4
    logic [QUANTUM_W-1:0] quantum;       // 1..15
    logic [9:0]           hist_start;    // LSB
    logic [DEAD_W-1:0]    dead_time;     // LSB, 0..512
    logic [13:0]          ref_start;     // LSB
    logic [COUNT_W-1:0]   ref_min;       // counts
    logic                 ref_enable;
    logic [2:0]           pre_len_log2;  // 0..6
    logic [5:0]           guard;         // bins
    logic [LIVE_W-1:0]    live_floor;    // shots
    logic [K_W-1:0]       k;             // Q4.4
    logic [RADIUS_W-1:0]  radius;        // 1..15
    logic [RADIUS_W-1:0]  zradius;       // 1..15, zoom bins
    walk_t [WALK_ENTRIES-1:0] walk;      // by intensity octave
    tap_t [TAPS-1:0]      tmpl_coarse;   // Q2.14, tap 7 is the centre
    tap_t [TAPS-1:0]      tmpl_zoom;     // Q2.14
    logic [XT_R_W-1:0]    xt_range;      // R, 0..32 range bins
    logic                 xt_adapt;      // tracking adaptation allowed
    logic [HOLD_W-1:0]    xt_hold;       // hold-over columns
    logic [DT_W-1:0]      xt_dt_gain;    // Q4.4, 0 disables the detector
    logic [MU_W-1:0]      xt_mu;         // Q1.15, 1..0xFFF0
    logic [EPS_W-1:0]     xt_eps;        // 1..65535
    logic [ALIGN_W-1:0]   xt_align;      // reference bin under range bin 0
  } ctx_t;

  // ==========================================================================
  // Context views
  // ==========================================================================

  // Each unit takes only the context fields it reads, in ctx_t order, so a
  // layout block carries no pins for the rest.
  typedef struct packed {
    logic [9:0]           hist_start;
    logic [DEAD_W-1:0]    dead_time;
    logic [13:0]          ref_start;
    logic                 ref_enable;
  } ingress_ctx_t;

  typedef struct packed {
    logic [9:0]           skew;
    logic [9:0]           gate_start;
    logic [9:0]           gate_end;
    logic                 enable;
  } ingress_chan_t;

  typedef struct packed {
    logic [G_W-1:0]       g;
    logic [QUANTUM_W-1:0] quantum;
  } admit_ctx_t;

  typedef struct packed {
    logic [SHOTS_W-1:0]   shots_coarse;
    logic [SHOTS_W-1:0]   shots_zoom;
    logic [6:0]           columns;
  } seq_ctx_t;

  typedef struct packed {
    logic [COUNT_W-1:0]   ref_min;
    logic                 ref_enable;
  } dsp_ctx_t;

  typedef struct packed {
    logic [SHOTS_W-1:0]   shots_coarse;
    logic [SHOTS_W-1:0]   shots_zoom;
    logic [DEAD_W-1:0]    dead_time;
    logic [2:0]           pre_len_log2;
    logic [5:0]           guard;
    logic [LIVE_W-1:0]    live_floor;
  } pileup_ctx_t;

  typedef struct packed {
    logic [9:0]           gate_start;
    logic [9:0]           gate_end;
  } pileup_chan_t;

  typedef struct packed {
    logic [2:0]           pre_len_log2;
    logic [K_W-1:0]       k;
    logic [XT_R_W-1:0]    xt_range;
    logic                 xt_adapt;
    logic [HOLD_W-1:0]    xt_hold;
    logic [DT_W-1:0]      xt_dt_gain;
    logic [MU_W-1:0]      xt_mu;
    logic [EPS_W-1:0]     xt_eps;
    logic [ALIGN_W-1:0]   xt_align;
  } xtalk_ctx_t;

  typedef struct packed {
    tap_t [TAPS-1:0]      tmpl_coarse;
    tap_t [TAPS-1:0]      tmpl_zoom;
  } mfilt_ctx_t;

  typedef struct packed {
    logic [SHOTS_W-1:0]   shots_coarse;
    logic [SHOTS_W-1:0]   shots_zoom;
    logic [K_W-1:0]       k;
    logic [RADIUS_W-1:0]  radius;
    logic [RADIUS_W-1:0]  zradius;
    logic [XT_R_W-1:0]    xt_range;
  } peak_ctx_t;

  typedef struct packed {
    logic [9:0]           hist_start;
    logic [13:0]          ref_start;
    walk_t [WALK_ENTRIES-1:0] walk;
  } range_ctx_t;

  typedef struct packed {
    logic signed [15:0]   offset;
  } range_chan_t;

  // each view function takes the whole context and keeps a few fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ingress_ctx_t ingress_ctx_of(input ctx_t ctx);
    ingress_ctx_t view;
    view.hist_start = ctx.hist_start;
    view.dead_time  = ctx.dead_time;
    view.ref_start  = ctx.ref_start;
    view.ref_enable = ctx.ref_enable;
    return view;
  endfunction

  function automatic ingress_chan_t ingress_chan_of(input chan_cfg_t cfg);
    ingress_chan_t view;
    view.skew       = cfg.skew;
    view.gate_start = cfg.gate_start;
    view.gate_end   = cfg.gate_end;
    view.enable     = cfg.enable;
    return view;
  endfunction

  function automatic admit_ctx_t admit_ctx_of(input ctx_t ctx);
    admit_ctx_t view;
    view.g       = ctx.g;
    view.quantum = ctx.quantum;
    return view;
  endfunction

  function automatic seq_ctx_t seq_ctx_of(input ctx_t ctx);
    seq_ctx_t view;
    view.shots_coarse = ctx.shots_coarse;
    view.shots_zoom   = ctx.shots_zoom;
    view.columns      = ctx.columns;
    return view;
  endfunction

  function automatic dsp_ctx_t dsp_ctx_of(input ctx_t ctx);
    dsp_ctx_t view;
    view.ref_min    = ctx.ref_min;
    view.ref_enable = ctx.ref_enable;
    return view;
  endfunction

  function automatic pileup_ctx_t pileup_ctx_of(input ctx_t ctx);
    pileup_ctx_t view;
    view.shots_coarse = ctx.shots_coarse;
    view.shots_zoom   = ctx.shots_zoom;
    view.dead_time    = ctx.dead_time;
    view.pre_len_log2 = ctx.pre_len_log2;
    view.guard        = ctx.guard;
    view.live_floor   = ctx.live_floor;
    return view;
  endfunction

  function automatic pileup_chan_t pileup_chan_of(input chan_cfg_t cfg);
    pileup_chan_t view;
    view.gate_start = cfg.gate_start;
    view.gate_end   = cfg.gate_end;
    return view;
  endfunction

  function automatic xtalk_ctx_t xtalk_ctx_of(input ctx_t ctx);
    xtalk_ctx_t view;
    view.pre_len_log2 = ctx.pre_len_log2;
    view.k            = ctx.k;
    view.xt_range     = ctx.xt_range;
    view.xt_adapt     = ctx.xt_adapt;
    view.xt_hold      = ctx.xt_hold;
    view.xt_dt_gain   = ctx.xt_dt_gain;
    view.xt_mu        = ctx.xt_mu;
    view.xt_eps       = ctx.xt_eps;
    view.xt_align     = ctx.xt_align;
    return view;
  endfunction

  function automatic mfilt_ctx_t mfilt_ctx_of(input ctx_t ctx);
    mfilt_ctx_t view;
    view.tmpl_coarse = ctx.tmpl_coarse;
    view.tmpl_zoom   = ctx.tmpl_zoom;
    return view;
  endfunction

  function automatic peak_ctx_t peak_ctx_of(input ctx_t ctx);
    peak_ctx_t view;
    view.shots_coarse = ctx.shots_coarse;
    view.shots_zoom   = ctx.shots_zoom;
    view.k            = ctx.k;
    view.radius       = ctx.radius;
    view.zradius      = ctx.zradius;
    view.xt_range     = ctx.xt_range;
    return view;
  endfunction

  function automatic range_ctx_t range_ctx_of(input ctx_t ctx);
    range_ctx_t view;
    view.hist_start = ctx.hist_start;
    view.ref_start  = ctx.ref_start;
    view.walk       = ctx.walk;
    return view;
  endfunction

  function automatic range_chan_t range_chan_of(input chan_cfg_t cfg);
    range_chan_t view;
    view.offset = cfg.offset;
    return view;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Sequencer to datapath
  // ==========================================================================

  // A marker with live low ends the previous shot without starting one, so
  // the last shot before a stop or an abort is still finalized.
  typedef struct packed {
    logic             live;    // a shot starts
    logic             zoom;    // pass of the shot
    logic             parity;  // shot parity
    logic             bank;    // bank of the period
    logic [CTX_W-1:0] ctx;     // context of the shot's column
    logic             first;   // first shot of the period
  } shot_t;

  // one column of a period
  typedef struct packed {
    logic             valid;
    logic [COL_W-1:0] addr;
    logic [15:0]      seq;
    logic [CTX_W-1:0] ctx;
    logic             drop;    // aborted, read and clear only
    logic             overrun; // a boundary of the column's passes was held
  } col_ref_t;

  typedef struct packed {
    logic     bank;
    col_ref_t coarse;  // column of the period's coarse pass
    col_ref_t zoom;    // column of the period's zoom pass
  } col_info_t;

  // ==========================================================================
  // Zoom plans
  // ==========================================================================

  typedef struct packed {
    logic              valid;
    logic [ZPOS_W-1:0] start;  // first zoom bin of the window
  } zwin_t;

  // valid windows first, in increasing start order
  typedef zwin_t [ZOOM_WINDOWS-1:0] zplan_t;

  // ==========================================================================
  // Event path
  // ==========================================================================

  // offered event, ingress to admission
  typedef struct packed {
    hbin_t bin;     // event-layout bin
    logic  parity;  // shot parity
    logic  bank;
  } offer_t;

  typedef enum logic [2:0] {
    REGION_SPAN  = 3'd0,
    REGION_GATE  = 3'd1,
    REGION_ZOOM0 = 3'd2,
    REGION_ZOOM1 = 3'd3,
    REGION_ZOOM2 = 3'd4
  } region_e;

  // entry record, ingress to admission
  typedef struct packed {
    region_e region;
    hbin_t   start;   // event-layout bin where the region starts
    logic [4:0] slot; // live-from offset minus one
    logic    parity;
    logic    bank;
  } entry_t;

  // histogram update, admission to engine (either layout)
  typedef struct packed {
    logic                bank;
    logic [ENG_CH_W-1:0] ch;
    hbin_t               bin;
  } hupd_t;

  typedef struct packed {
    logic                 bank;
    logic [REF_BIN_W-1:0] bin;
  } ref_upd_t;

  // ==========================================================================
  // DSP stream
  // ==========================================================================

  typedef enum logic [1:0] {
    JOB_REF    = 2'd0,
    JOB_COARSE = 2'd1,
    JOB_ZOOM   = 2'd2
  } job_kind_e;

  typedef struct packed {
    job_kind_e        kind;
    logic [CH_W-1:0]  ch;
    logic [CTX_W-1:0] ctx;
    logic             drop;
    logic             no_ref;
    logic             overrun;
    logic             col_first;  // first job of its kind in the period
    logic             col_last;   // last job of its kind in the period
    logic             per_last;   // last job of the period's DSP work
    logic             bank;       // bank of the period
    logic [COL_W-1:0] col_addr;
    logic [15:0]      col_seq;
  } job_t;

  typedef enum logic [1:0] {
    SEG_SPAN_ENTRY = 2'd0,
    SEG_GATE_ENTRY = 2'd1,
    SEG_BINS       = 2'd2,
    SEG_ZENTRY     = 2'd3
  } seg_e;

  // bank reader to pile-up
  typedef struct packed {
    job_t            job;
    seg_e            seg;
    logic [PAIR_W-1:0] pair;   // pair index within the segment
    count_t [1:0]    hist;     // [0] even bin, [1] odd bin
    count_t [1:0]    trunc;    // truncation or entry counts
    logic            last;     // last beat of the job
  } rd_beat_t;

  // pile-up to canceller (JOB_REF beats carry the reference bins)
  typedef struct packed {
    job_t              job;
    logic [PAIR_W-1:0] pair;
    lambda_t [1:0]     lambda;
    live_t [1:0]       live;
    logic [1:0]        nodata;
    logic [1:0]        sat;
    amb_t              amb_sum;
    logic              last;
  } lam_beat_t;

  localparam int RANGE_PAIRS = RANGE_BINS / 2;
  localparam int PRE_PAIRS   = PRE_BINS / 2;

  typedef logic signed [MF_W-1:0] mf_t;
  typedef logic [BASE_W-1:0]      base_t;

  // canceller to matched filter, range pairs only
  typedef struct packed {
    job_t                    job;
    logic [PAIR_W-1:0]       pair;         // range pair 0..351, zoom pair 0..47
    lambda_t [1:0]           resid;        // lambda - A - y, Q4.11
    base_t [1:0]             base;         // A + max(0, y), Q5.11
    live_t [1:0]             live;
    logic [1:0]              nodata;
    logic [1:0]              sat;
    logic                    double_talk;  // final from pair R/2 on
    logic                    last;
  } xt_beat_t;

  // matched filter to peak detector, range pairs only
  typedef struct packed {
    job_t                          job;
    logic [PAIR_W-1:0]             pair;
    mf_t [1:0]                     mf;       // filtered residual, Q12.11
    base_t [1:0]                   base;
    live_t [1:0]                   live;
    logic [1:0]                    nodata;
    logic [1:0]                    sat;
    logic [S2_W-1:0]               energy;   // template energy, Q7.14
    logic [TAP_W-1:0]              tap_max;  // largest tap magnitude, Q2.14
    logic                          double_talk;
    logic                          last;
  } mf_beat_t;

  // ==========================================================================
  // Reference time and echo candidates
  // ==========================================================================

  // reference window sums of a zoom column, reader to range estimator
  typedef struct packed {
    logic [17:0]         sum;     // S0
    logic [23:0]         moment;  // S1, LSB
    logic [REF_ZS_W-1:0] start;   // Z
    logic                no_ref;
  } t0_stats_t;

  localparam int CAND_F_W   = MF_W - 1;  // F of a peak, F > 0
  localparam int INTERP_P_W = MF_W + 1;  // Fr - Fl
  localparam int INTERP_Q_W = MF_W + 2;  // 2 F0 - Fl - Fr

  // an echo before interpolation, peak detector to range estimator
  typedef struct packed {
    logic                         zoom;        // zoom peak, else coarse-only
    logic [ZPOS_W-1:0]            pos;         // s_w + d, or range bin r
    logic [CAND_F_W-1:0]          f;           // filter output, Q12.11
    logic signed [INTERP_P_W-1:0] p;
    logic [INTERP_Q_W-1:0]        q;           // > 0
    logic [15:0]                  intensity;
    logic [7:0]                   confidence;
    logic                         sat;
  } cand_t;

  typedef enum logic [1:0] {
    ITEM_CAND    = 2'd0,  // an echo of the job
    ITEM_JOB_END = 2'd1   // the job's last item
  } item_kind_e;

  // peak detector to range estimator, one item per transfer
  typedef struct packed {
    item_kind_e kind;
    job_t       job;
    logic       double_talk;  // the channel's canceller flag (coarse jobs)
    cand_t      cand;
  } pk_item_t;

  // ==========================================================================
  // Records
  // ==========================================================================

  typedef enum logic [1:0] {
    REC_START    = 2'd0,
    REC_ECHO     = 2'd1,
    REC_END      = 2'd2,
    REC_END_DROP = 2'd3
  } rec_kind_e;

  localparam logic [1:0] BEAT_ECHO   = 2'b01;
  localparam logic [1:0] BEAT_HEADER = 2'b10;

  localparam int REC_BEATS_MAX = 129;
  localparam int RANGE_W       = 19;

  typedef struct packed {
    logic [1:0]        beat;        // BEAT_ECHO
    logic [CH_W-1:0]   ch;
    logic [1:0]        index;
    logic              double_talk;
    logic              no_ref;
    logic              saturated;
    logic              coarse_only;
    logic signed [RANGE_W-1:0] range;  // 1/16 TDC LSB
    logic [15:0]       intensity;
    logic [7:0]        confidence;
    logic [7:0]        rsvd;
  } echo_rec_t;

  typedef struct packed {
    logic [1:0]       beat;         // BEAT_HEADER
    logic [COL_W-1:0] col_addr;
    logic [7:0]       count;
    logic [15:0]      col_seq;
    logic [29:0]      rsvd;
    logic             overrun;
    logic             no_ref;
  } header_rec_t;

  // ==========================================================================
  // Sequencer state, as read in STATUS
  // ==========================================================================

  typedef enum logic [2:0] {
    SEQ_INIT     = 3'd0,
    SEQ_IDLE     = 3'd1,
    SEQ_RUN      = 3'd2,
    SEQ_STOPPING = 3'd3,
    SEQ_ABORTING = 3'd4
  } seq_state_e;

  // ==========================================================================
  // Register map (byte addresses)
  // ==========================================================================

  localparam int REG_ADDR_W = 12;

  localparam logic [11:0] REG_ID          = 12'h000;
  localparam logic [11:0] REG_CTRL        = 12'h004;
  localparam logic [11:0] REG_STATUS      = 12'h008;
  localparam logic [11:0] REG_IRQ_RAW     = 12'h00C;
  localparam logic [11:0] REG_IRQ_EN      = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS  = 12'h014;
  localparam logic [11:0] REG_DITHER      = 12'h018;
  localparam logic [11:0] REG_LASER_IDLE  = 12'h020;
  localparam logic [11:0] REG_OVERRUNS    = 12'h024;
  localparam logic [11:0] REG_COL_DROPS   = 12'h028;
  localparam logic [11:0] REG_COL_DONE    = 12'h02C;
  localparam logic [11:0] REG_CNT_SEL     = 12'h030;
  localparam logic [11:0] REG_CNT_OFFERED = 12'h034;
  localparam logic [11:0] REG_CNT_ACCEPT  = 12'h038;
  localparam logic [11:0] REG_CNT_TRUNC   = 12'h03C;
  localparam logic [11:0] REG_CNT_NOTKEPT = 12'h040;
  localparam logic [11:0] REG_CNT_ORDER   = 12'h044;
  localparam logic [11:0] REG_CNT_PORT    = 12'h048;
  localparam logic [11:0] REG_CNT_CLEAR   = 12'h04C;
  localparam logic [11:0] REG_XT_CAL      = 12'h050;
  localparam logic [11:0] REG_XT_WSEL     = 12'h054;
  localparam logic [11:0] REG_XT_WDATA    = 12'h058;
  localparam logic [11:0] REG_REC_ERRS    = 12'h05C;
  localparam logic [11:0] REG_PASS_MIN    = 12'h060;

  localparam logic [11:0] REG_SHOTS       = 12'h100;
  localparam logic [11:0] REG_COLUMNS     = 12'h104;
  localparam logic [11:0] REG_ADMIT       = 12'h108;
  localparam logic [11:0] REG_TIMING      = 12'h10C;
  localparam logic [11:0] REG_REF         = 12'h110;
  localparam logic [11:0] REG_AMBIENT     = 12'h114;
  localparam logic [11:0] REG_PEAK        = 12'h118;
  localparam logic [11:0] REG_CHAN_EN     = 12'h11C;
  localparam logic [11:0] REG_XT_CTRL     = 12'h120;
  localparam logic [11:0] REG_XT_STEP     = 12'h124;
  localparam logic [11:0] REG_XT_ALIGN    = 12'h128;
  localparam logic [11:0] REG_TMPL_COARSE = 12'h140;  // 8 words, 2 taps each
  localparam logic [11:0] REG_TMPL_ZOOM   = 12'h160;  // 8 words, 2 taps each
  localparam logic [11:0] REG_WALK        = 12'h180;  // 8 words, 2 entries each
  localparam logic [11:0] REG_CHAN_BASE   = 12'h200;  // 8 bytes per channel
  localparam logic [11:0] REG_CHAN_SKEW   = 12'h000;  // offset in the pair
  localparam logic [11:0] REG_CHAN_GATE   = 12'h004;

  localparam logic [31:0] ID_VALUE = 32'h424B_0100;

  // CTRL bits
  localparam int CTRL_ENABLE = 0;
  localparam int CTRL_STOP   = 1;
  localparam int CTRL_ABORT  = 2;
  localparam int CTRL_COMMIT = 3;
  localparam int CTRL_CAL    = 4;

  // interrupt bits
  localparam int IRQ_W          = 9;
  localparam int IRQ_COL_READY  = 0;
  localparam int IRQ_COL_DROP   = 1;
  localparam int IRQ_OVERRUN    = 2;
  localparam int IRQ_STOPPED    = 3;
  localparam int IRQ_PORT_ERR   = 4;
  localparam int IRQ_COMMIT     = 5;
  localparam int IRQ_REC_ERR    = 6;
  localparam int IRQ_CAL_DONE   = 7;
  localparam int IRQ_COMMIT_ERR = 8;

  // ==========================================================================
  // Per-column shot-rate limit defaults (synthesis parameters)
  // ==========================================================================

  localparam int RATE_MIN_INTERVAL = 224;
  localparam int RATE_BUCKET_DEPTH = 64;
  localparam int RATE_REFILL_CYC   = 256;

  // ==========================================================================
  // Minimum pass length
  // ==========================================================================

  // Worst DSP work of a period with both columns and 32 MAC lanes, from
  // i_col_done to the strobe of the boundary that reuses its bank.
  localparam int WORK_JOB_CYC    = 512;   // zoom and coarse reads per channel
  localparam int WORK_BATCH_CYC  = 32;    // batch pairs per channel spacing, R = 32
  localparam int WORK_BATCH_LOOP = 26;    // batch loop, least channel spacing
  localparam int WORK_FIXED_CYC  = 341;   // release, reference job, loop, tail, strobe
  localparam int WORK_MARGIN_CYC = 1024;

  function automatic int dsp_work_cyc(input int num_ch);
    int spacing;
    spacing = (num_ch > WORK_BATCH_LOOP) ? num_ch : WORK_BATCH_LOOP;
    return WORK_JOB_CYC * num_ch + WORK_BATCH_CYC * spacing + WORK_FIXED_CYC + WORK_MARGIN_CYC;
  endfunction

  // Elaboration constant only, so the divide never reaches a signal.
  function automatic int pass_min(input int num_ch);
    return (dsp_work_cyc(num_ch) + RATE_MIN_INTERVAL - 1) / RATE_MIN_INTERVAL;
  endfunction

  // verilog_format: on

endpackage

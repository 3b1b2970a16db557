// ============================================================================
// bk_peak_pkg.sv : peak detector internal widths and types
// ============================================================================

package bk_peak_pkg;

  import bk_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int FPOS_W = MF_W - 1;  // F of a bin with F > 0
  localparam int KSQ_W = 2 * K_W;  // kq^2
  localparam int TMAG_W = TAP_W - 1;  // largest tap, at most 32767
  localparam int X_W = FPOS_W + LIVE_W;  // F * L
  localparam int MG_W = KSQ_W + TMAG_W - 13;  // (kq^2 * T) >> 13
  localparam int BL_W = BASE_W + LIVE_W;  // b * L
  localparam int KS_W = KSQ_W + S2_W;  // kq^2 * S2
  localparam int MC_W = 31;  // M, clamped below 2^31
  localparam int MSQ_W = 2 * MC_W;  // M^2
  localparam int LIM_W = KS_W + BL_W;  // kq^2 * S2 * b * L
  localparam int Q_W = S2_W + BL_W;  // S2 * b * L
  localparam int R_W = 66;  // M^2 * 2^11, clamped
  localparam int RBIN_W = 10;  // range bin, or 32 w + d in a zoom job
  localparam int ECHOES = 4;
  localparam int ECHO_CNT_W = 3;
  localparam int SEL_W = 2;
  localparam int WIN_W = 2;  // zoom window index
  localparam int DBIN_W = 5;  // bin within a zoom window
  localparam int XR_W = XT_R_W;  // R of the planner, 0 to 32
  localparam int OFFSET_W = 9;  // sub-bin offset u, -128 to 128
  localparam int PMAG_W = INTERP_P_W;  // |p|
  localparam int DIV_NUM_W = PMAG_W + 8;  // 256 |p| + q
  localparam int DIV_DEN_W = INTERP_Q_W + 1;  // 2 q
  localparam int DIV_QUO_W = 8;
  localparam int GAIN_COARSE_LOG = 8;  // 2 G of a coarse peak

  // ==========================================================================
  // Stream positions
  // ==========================================================================

  localparam int WIN_PAIRS = 9;  // suppression window, pair ages 0 to 8

  localparam logic [PAIR_W-1:0] PAIR_LAST = PAIR_W'(unsigned'(RANGE_PAIRS - 1));
  localparam logic [PAIR_W-1:0] ZPAIR_LAST = PAIR_W'(unsigned'(ZOOM_PAIRS - 1));
  localparam logic [ECHO_CNT_W-1:0] ECHO_LIMIT = 3'd4;
  localparam logic [RADIUS_W-1:0] RADIUS_MIN = 4'd1;
  localparam logic [XR_W-1:0] XR_MAX = XR_W'(unsigned'(XT_R_MAX));

  // ==========================================================================
  // Types
  // ==========================================================================

  // one bin in the suppression window
  typedef struct packed {
    mf_t   f;
    logic  part;   // data bin of a valid window of a coarse or zoom job
    logic  inner;  // may be a peak (zoom bins 1 to 30, every range bin)
    live_t live;
    base_t base;
    logic  sat;
  } pk_bin_t;

  // local maximum leaving the window, with its neighbours
  typedef struct packed {
    logic [RBIN_W-1:0] bin;
    logic [FPOS_W-1:0] f;
    mf_t               f_left;
    mf_t               f_right;
    logic              near_ok;  // both neighbours are data bins of the window
    live_t             live;
    base_t             base;
    logic              sat;
  } pk_cand_t;

  // kept echo
  typedef struct packed {
    logic [RBIN_W-1:0]            bin;
    logic [FPOS_W-1:0]            f;
    logic [R_W-1:0]               r;      // M^2 * 2^11
    logic [Q_W-1:0]               scale;  // S2 * b * L
    logic signed [INTERP_P_W-1:0] p;
    logic [INTERP_Q_W-1:0]        q;
    logic                         sat;
  } pk_echo_t;

  // per-job values, two jobs in flight
  typedef struct packed {
    job_t                                job;
    logic                                double_talk;
    logic [SHOTS_W-1:0]                  shots;
    logic [XR_W-1:0]                     r_lim;        // R = min(xt_range, 32)
    logic [ZOOM_WINDOWS-1:0][ZPOS_W-1:0] starts;       // plan of a zoom job
  } pk_job_t;

  // threshold constants of a job
  typedef struct packed {
    logic [KSQ_W-1:0]  k_sq;
    logic [TMAG_W-1:0] t_max;
    logic [S2_W-1:0]   energy;
  } pk_limit_t;

endpackage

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
  localparam int RBIN_W = 10;  // range bin
  localparam int ECHOES = 4;
  localparam int ECHO_CNT_W = 3;

  // ==========================================================================
  // Stream positions
  // ==========================================================================

  localparam int WIN_PAIRS = 9;  // suppression window, pair ages 0 to 8

  localparam logic [PAIR_W-1:0] PAIR_LAST = PAIR_W'(unsigned'(RANGE_PAIRS - 1));
  localparam logic [ECHO_CNT_W-1:0] ECHO_LIMIT = 3'd4;
  localparam logic [RADIUS_W-1:0] RADIUS_MIN = 4'd1;

  // ==========================================================================
  // Types
  // ==========================================================================

  // one bin in the suppression window
  typedef struct packed {
    mf_t   f;
    logic  part;  // bin with data in a coarse job
    live_t live;
    base_t base;
    logic  sat;
  } pk_bin_t;

  // local maximum leaving the window
  typedef struct packed {
    logic [RBIN_W-1:0] bin;
    logic [FPOS_W-1:0] f;
    live_t             live;
    base_t             base;
    logic              sat;
  } pk_cand_t;

  // kept echo
  typedef struct packed {
    logic [RBIN_W-1:0] bin;
    logic [FPOS_W-1:0] f;
    logic [R_W-1:0]    r;    // M^2 * 2^11
    logic [Q_W-1:0]    q;    // S2 * b * L
    logic              sat;
  } pk_echo_t;

  // per-job values, two jobs in flight
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic               coarse;
    logic               drop;
    logic               no_ref;
    logic               double_talk;
    logic               col_last;
    logic [SHOTS_W-1:0] shots;
  } pk_job_t;

  // threshold constants of a job
  typedef struct packed {
    logic [KSQ_W-1:0]  k_sq;
    logic [TMAG_W-1:0] t_max;
    logic [S2_W-1:0]   energy;
  } pk_limit_t;

endpackage

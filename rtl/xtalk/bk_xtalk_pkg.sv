// ============================================================================
// bk_xtalk_pkg.sv : crosstalk canceller widths and MAC tags
// ============================================================================

package bk_xtalk_pkg;

  import bk_pkg::*;

  // ==========================================================================
  // Regressor and samples
  // ==========================================================================

  localparam int X_OFS = TAPS - 1;  // x[m] sits at entry m + X_OFS
  localparam int X_IDX_W = 6;
  localparam int SAMPLE_W = 5;
  localparam int SAMPLES = XT_R_MAX;
  localparam int PRE_PAIR_END = PRE_PAIRS;  // first range pair of a coarse job
  localparam int REF_PAIR_LAST = REF_COARSE_BINS / 2 - 1;
  localparam int RANGE_PAIR_LAST = RANGE_PAIRS - 1;

  typedef logic signed [LAMBDA_W-1:0] xval_t;
  typedef logic [SAMPLE_W-1:0] sample_t;
  typedef logic [3:0] group_t;  // tap group of a MAC beat

  // ==========================================================================
  // Arithmetic widths
  // ==========================================================================

  localparam int D_W = 24;  // lambda - A, exact
  localparam int ENERGY_W = 36;  // p_i, at most 2^34
  localparam int DEN_W = 38;  // den_i, leading one placed at bit 37
  localparam int DEN_TOP = 37;
  localparam int DN_W = 16;
  localparam int Q_W = 17;
  localparam int Z_W = 6;
  localparam int REM_W = 17;
  localparam int STEP_V_W = 34;  // q * e
  localparam int STEP_U_W = 47;  // q * e * 2^13
  localparam int STEP_LIFT = 13;
  localparam int Y_FULL_W = 27;  // unsaturated batch prediction
  localparam int DELTA_W = 18;  // rounded g * x / 2^15
  localparam int KQ2_W = 16;
  localparam logic [MU_W-1:0] MU_MAX = 16'hFFF0;  // keeps mu below 2 after dn truncation

  // ==========================================================================
  // Weights
  // ==========================================================================

  typedef logic signed [W_W-1:0] weight_t;
  typedef weight_t [TAPS-1:0] wword_t;

  // ==========================================================================
  // MAC tags
  // ==========================================================================

  typedef enum logic [1:0] {
    KIND_NONE    = 2'd0,
    KIND_ENERGY  = 2'd1,
    KIND_PREDICT = 2'd2,
    KIND_BATCH   = 2'd3
  } mac_kind_e;

  typedef struct packed {
    mac_kind_e       kind;
    logic [CH_W-1:0] ch;      // batch filter channel
    sample_t sample;          // sample, or beat pair j of the energy and prediction
    logic            filter;  // half 0 holds a batch filter
    logic            update;  // half 1 holds a batch update
    logic [1:0]      rsvd;
  } xt_tag_t;

  // operand source of one half
  typedef enum logic [1:0] {
    OPND_NONE   = 2'd0,
    OPND_X      = 2'd1,
    OPND_WEIGHT = 2'd2,
    OPND_STEP   = 2'd3
  } opnd_e;

endpackage

// ============================================================================
// bk_pileup_pkg.sv : pile-up unit types and CORDIC constants
// ============================================================================

package bk_pileup_pkg;

  import bk_pkg::*;

  // ==========================================================================
  // Bin arithmetic
  // ==========================================================================

  localparam int DBIN_MAX = 32;  // longest dead-time window, in bins of the job
  localparam int DBIN_W = 6;
  localparam int PREFIX_W = 17;  // event prefix sum, kept modulo 2^17
  localparam int ENTRY_SUM_W = 17;  // 32 entry counts of 4095
  localparam int TRUNC_SUM_W = 13;
  localparam int TRUNC_SUM_MAX = 8191;
  localparam int HITS_W = 13;
  localparam int LIVE_SUM_W = 20;  // signed N - T - S - E
  localparam int SLOT_W = 5;
  localparam int HISTORY = 16;  // pairs of prefix sums kept for S
  localparam int HISTORY_W = 5;
  localparam int ENTRY_PAIRS = 16;
  localparam int BIN_PAIRS = 384;
  localparam int REF_PAIRS = 32;
  localparam int REGIONS = 3;  // entry regions kept at once
  localparam int REGION_W = 2;
  localparam int AMB_PAIR_MIN = 32;  // first pair of range bin 0

  // unsigned forms for compares
  localparam logic [DBIN_W-1:0] DBIN_LIMIT = DBIN_W'(unsigned'(DBIN_MAX));
  localparam logic [6:0] PRE_BINS_U7 = 7'(unsigned'(PRE_BINS));
  localparam logic [CBIN_W-1:0] PRE_BINS_U = CBIN_W'(unsigned'(PRE_BINS));
  localparam logic [CBIN_W-1:0] SLOTS_U = CBIN_W'(unsigned'(ENTRY_SLOTS));
  localparam logic [CBIN_W:0] PRE_BINS_U11 = (CBIN_W + 1)'(unsigned'(PRE_BINS));
  localparam logic [CBIN_W:0] SLOTS_U11 = (CBIN_W + 1)'(unsigned'(ENTRY_SLOTS));
  localparam logic [PAIR_W-1:0] ENTRY_PAIRS_U = PAIR_W'(unsigned'(ENTRY_PAIRS));
  localparam logic [PAIR_W-1:0] BIN_PAIRS_U = PAIR_W'(unsigned'(BIN_PAIRS));
  localparam logic [PAIR_W-1:0] REF_PAIRS_U = PAIR_W'(unsigned'(REF_PAIRS));
  localparam logic [PAIR_W-1:0] ZOOM_PAIRS_U = PAIR_W'(unsigned'(ZOOM_PAIRS));
  localparam logic [PAIR_W-1:0] AMB_PAIR_U = PAIR_W'(unsigned'(AMB_PAIR_MIN));

  typedef logic [PREFIX_W-1:0] prefix_t;
  typedef logic [ENTRY_SUM_W-1:0] entry_sum_t;
  typedef logic [TRUNC_SUM_W-1:0] trunc_sum_t;
  typedef logic [HITS_W-1:0] hits_t;
  typedef logic signed [LIVE_SUM_W-1:0] live_sum_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // ==========================================================================
  // CORDIC lane
  // ==========================================================================

  localparam int CORDIC_ITER = 17;
  localparam int CORDIC_FRAC = 18;
  localparam int MANT_W = 12;
  localparam int EXP_W = 4;
  localparam int CORDIC_X_W = 20;  // unsigned, [1.65, 4)
  localparam int CORDIC_Y_W = 21;  // signed, (-2, 2)
  localparam int CORDIC_Z_W = 20;  // signed, (-0.55, 0.55)
  localparam int CORDIC_SUM_W = 22;  // signed, units of 2^-17
  localparam int SEED_SHIFT = CORDIC_FRAC - (MANT_W - 1);
  localparam int ROUND_SHIFT = 17 - LAMBDA_FRAC;
  localparam int LN2_Q17 = 90852;
  localparam int CORDIC_LATENCY = CORDIC_ITER + 3;
  localparam logic [EXP_W-1:0] MANT_TOP = EXP_W'(unsigned'(MANT_W - 1));

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [EXP_W-1:0] exp_t;
  typedef logic [CORDIC_X_W-1:0] cordic_x_t;
  typedef logic signed [CORDIC_Y_W-1:0] cordic_y_t;
  typedef logic signed [CORDIC_Z_W-1:0] cordic_z_t;
  typedef logic signed [CORDIC_SUM_W-1:0] cordic_sum_t;

  typedef struct packed {
    logic      zero;
    exp_t      scale;  // a - b
    cordic_x_t x;
    cordic_y_t y;
    cordic_z_t z;
  } cordic_vector_t;

  // shift of iteration k, with 4 and 13 repeated
  function automatic int cordic_shift(input int k);
    if (k < 4) return k + 1;
    if (k < 14) return k;
    return k - 1;
  endfunction

  // round(atanh(2^-s) * 2^18)
  function automatic int cordic_angle(input int s);
    case (s)
      1:       return 143997;
      2:       return 66955;
      3:       return 32940;
      4:       return 16405;
      5:       return 8195;
      default: return 1 << (CORDIC_FRAC - s);
    endcase
  endfunction

  // ==========================================================================
  // Side band
  // ==========================================================================

  typedef struct packed {
    live_t live;
    logic  nodata;
    logic  sat;
    logic  ambient;  // bin lies in the pre-pulse gate
  } bin_tag_t;

  typedef struct packed {
    job_t              job;
    logic [PAIR_W-1:0] pair;
    logic              last;
  } pair_tag_t;

  // ==========================================================================
  // Live-count pipeline stages
  // ==========================================================================

  typedef struct packed {
    count_t              hist;
    count_t              trunc;
    trunc_sum_t          trunc_sum;
    prefix_t             prefix;
    prefix_t             prefix_old;
    logic                entry_use;
    logic [REGION_W-1:0] entry_region;
    slot_t               entry_slot;
    logic                out_gate;
    logic                ambient;
  } count_bin_t;

  typedef struct packed {
    logic       hist_full;
    hits_t      hits;
    trunc_sum_t trunc_sum;
    prefix_t    dead_sum;
    entry_sum_t entry_sum;
    logic       out_gate;
    logic       ambient;
  } sum_bin_t;

  typedef struct packed {
    logic      hist_full;
    hits_t     hits;
    live_sum_t live;
    logic      out_gate;
    logic      ambient;
  } live_bin_t;

endpackage

// ============================================================================
// bk_peak_pkg.sv : peak detector internal widths and types
// ============================================================================

package bk_peak_pkg;

  import bk_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int V_W = 24;  // signed P * lambda - A_sum
  localparam int VPOS_W = 21;  // v of a bin that passed v > 0
  localparam int SQ_W = 42;  // v^2
  localparam int M_W = 54;  // L * v^2
  localparam int KSQ_W = 16;  // k^2
  localparam int KAMB_W = 38;  // k^2 * A_sum
  localparam int C_W = 48;  // k^2 * A_sum * P * 8
  localparam int RBIN_W = 10;  // range bin
  localparam int ECHOES = 4;
  localparam int ECHO_CNT_W = 3;

  // ==========================================================================
  // Stream positions
  // ==========================================================================

  localparam int WIN_PAIRS = 9;  // suppression window, pair ages 0 to 8

  localparam logic [PAIR_W-1:0] PAIR_RANGE0 = 9'd32;  // first range pair
  localparam logic [PAIR_W-1:0] PAIR_LAST = 9'd383;
  localparam logic [RBIN_W-1:0] BIN_RANGE0 = 10'd64;
  localparam logic [ECHO_CNT_W-1:0] ECHO_LIMIT = 3'd4;
  localparam logic [2:0] PRE_LEN_LOG2_MAX = 3'd6;
  localparam logic [RADIUS_W-1:0] RADIUS_MIN = 4'd1;

  // ==========================================================================
  // Types
  // ==========================================================================

  // one bin in the suppression window
  typedef struct packed {
    logic signed [V_W-1:0] v;
    logic                  part;  // range bin with data
    live_t                 live;
    logic                  sat;
  } pk_bin_t;

  // local maximum leaving the window
  typedef struct packed {
    logic [RBIN_W-1:0] bin;
    logic [VPOS_W-1:0] v;
    live_t             live;
    logic              sat;
  } pk_cand_t;

  // kept echo
  typedef struct packed {
    logic [RBIN_W-1:0] bin;
    logic [VPOS_W-1:0] v;
    logic [M_W-1:0]    m;    // L * v^2
    logic              sat;
  } pk_echo_t;

  // per-job values, two jobs in flight
  typedef struct packed {
    logic [CH_W-1:0]    ch;
    logic               coarse;
    logic               drop;
    logic               no_ref;
    logic               col_last;
    logic [SHOTS_W-1:0] shots;
    logic [2:0]         pre_len_log2;
  } pk_job_t;

endpackage

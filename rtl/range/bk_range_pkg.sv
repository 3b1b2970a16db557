// ============================================================================
// bk_range_pkg.sv : range estimator internal widths and types
// ============================================================================

package bk_range_pkg;

  import bk_pkg::*;

  // constants aligned by hand
  // verilog_format: off

  // ==========================================================================
  // Widths
  // ==========================================================================

  localparam int ECHOES      = 4;
  localparam int SLOT_W      = 2;
  localparam int FILL_W      = 3;   // 0 to 4 echoes
  localparam int CANDS       = 2 * ECHOES;  // zoom peaks and listed echoes
  localparam int CAND_IDX_W  = 3;
  localparam int RANK_W      = 3;
  localparam int KEY_W       = 18;  // bin centre, 1/16 LSB from the trigger
  localparam int NEAR        = 256; // zoom peak repeats a listed echo
  localparam int U_W         = 9;   // sub-bin offset, -128 to 128
  localparam int WALK_IDX_W  = 4;
  localparam int T0_W        = 20;  // 1/16 LSB
  localparam int SUM_W       = 21;  // signed range before saturation
  localparam int INTENSITY_W = 16;
  localparam int F_W         = CAND_F_W;
  localparam int CONF_W      = 8;

  // interpolation divider, quotient at most G = 128
  localparam int PMAG_W      = INTERP_P_W;
  localparam int DIV_NUM_W   = PMAG_W + 8;
  localparam int DIV_DEN_W   = INTERP_Q_W + 1;
  localparam int DIV_QUO_W   = 8;
  localparam int G_ZOOM_LOG  = 5;   // 2 G for a zoom peak
  localparam int G_COARSE_LOG = 8;  // 2 G for a coarse peak

  // reference time divider, 16 S1 / S0 + 1/2 stays below 1024
  localparam int T0_NUM_W    = 30;
  localparam int T0_DEN_W    = 19;
  localparam int T0_QUO_W    = 10;

  localparam int PRE_TIME      = 16 * 16 * PRE_BINS;  // 16384
  localparam int ZOOM_CENTRE   = 16;
  localparam int COARSE_CENTRE = 128;
  localparam int ZOOM_POS_MAX  = ZPOS_MAX + ZOOM_BINS - 1;

  localparam int RANGE_MAX   = (1 << (RANGE_W - 1)) - 1;
  localparam int RANGE_MIN   = -(1 << (RANGE_W - 1));

  // verilog_format: on

  // ==========================================================================
  // Types
  // ==========================================================================

  // a coarse-only echo in the echo list
  typedef struct packed {
    logic [KEY_W-1:0]       key;         // bin centre
    logic signed [U_W-1:0]  u;
    logic [F_W-1:0]         f;
    logic [INTENSITY_W-1:0] intensity;
    logic [CONF_W-1:0]      confidence;
    logic                   sat;
  } list_entry_t;

  // an interpolated echo, ready for selection
  typedef struct packed {
    logic                   valid;
    logic                   zoom;
    logic [KEY_W-1:0]       key;         // bin centre
    logic [KEY_W-1:0]       arrival;     // bin centre plus u
    logic [F_W-1:0]         f;
    logic [INTENSITY_W-1:0] intensity;
    logic [CONF_W-1:0]      confidence;
    logic                   sat;
    logic [WALK_IDX_W-1:0]  walk_index;
  } echo_t;

  // a candidate waiting for its quotient
  typedef struct packed {
    logic                   zoom;
    logic                   bank;
    logic [CH_W-1:0]        ch;
    logic                   negative;
    logic [KEY_W-1:0]       key;
    logic [F_W-1:0]         f;
    logic [INTENSITY_W-1:0] intensity;
    logic [CONF_W-1:0]      confidence;
    logic                   sat;
  } pending_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  // highest set bit of F, 0 for F of 0 and 1, at most 15
  function automatic logic [WALK_IDX_W-1:0] walk_index(input logic [F_W-1:0] f);
    logic [WALK_IDX_W-1:0] index;
    index = '0;
    for (int b = 1; b < WALK_ENTRIES - 1; b++) begin
      if (f[b]) begin
        index = WALK_IDX_W'(b);
      end
    end
    if (|f[F_W-1:WALK_ENTRIES-1]) begin
      index = WALK_IDX_W'(WALK_ENTRIES - 1);
    end
    return index;
  endfunction

  // signed offset from the quotient
  function automatic logic signed [U_W-1:0] sub_bin(input logic negative,
                                                    input logic [DIV_QUO_W-1:0] quo);
    return negative ? -signed'(U_W'(quo)) : signed'(U_W'(quo));
  endfunction

  // a zoom peak or a listed coarse-only echo, ready for ranking
  function automatic echo_t to_echo(input list_entry_t entry, input logic valid, input logic zoom);
    echo_t echo;
    echo.valid      = valid;
    echo.zoom       = zoom;
    echo.key        = entry.key;
    echo.arrival    = entry.key + KEY_W'(entry.u);
    echo.f          = entry.f;
    echo.intensity  = entry.intensity;
    echo.confidence = entry.confidence;
    echo.sat        = entry.sat;
    echo.walk_index = walk_index(entry.f);
    return echo;
  endfunction

endpackage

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
  localparam int KEY_W       = 18;  // bin centre, 1/16 LSB after 16 HIST_START + 16384
  localparam int U_W         = 9;   // sub-bin offset, -128 to 128
  localparam int WALK_IDX_W  = 4;
  localparam int T0_W        = 20;  // 1/16 LSB
  localparam int SUM_W       = 21;  // signed range before saturation
  localparam int INTENSITY_W = 16;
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

  localparam int PRE_TIME    = 16 * 16 * PRE_BINS;  // 16384
  localparam int ZOOM_CENTRE = 16;
  localparam int COARSE_CENTRE = 128;

  localparam int RANGE_MAX   = (1 << (RANGE_W - 1)) - 1;
  localparam int RANGE_MIN   = -(1 << (RANGE_W - 1));

  // verilog_format: on

  // ==========================================================================
  // Types
  // ==========================================================================

  // a coarse-only echo in the echo list
  typedef struct packed {
    logic [CBIN_W-1:0]      bin;
    logic signed [U_W-1:0]  u;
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
    logic [ZPOS_W-1:0]      pos;
    logic [INTENSITY_W-1:0] intensity;
    logic [CONF_W-1:0]      confidence;
    logic                   sat;
  } pending_t;

  // ==========================================================================
  // Functions
  // ==========================================================================

  // highest set bit, 0 for intensities 0 and 1
  function automatic logic [WALK_IDX_W-1:0] walk_index(input logic [INTENSITY_W-1:0] intensity);
    logic [WALK_IDX_W-1:0] index;
    index = '0;
    for (int b = 1; b < INTENSITY_W; b++) begin
      if (intensity[b]) begin
        index = WALK_IDX_W'(b);
      end
    end
    return index;
  endfunction

  // bin centre and echo time of a zoom peak
  function automatic echo_t zoom_echo(input logic [ZPOS_W-1:0] pos, input logic negative,
                                      input logic [DIV_QUO_W-1:0] quo,
                                      input logic [INTENSITY_W-1:0] intensity,
                                      input logic [CONF_W-1:0] confidence, input logic sat);
    echo_t                 echo;
    logic signed [U_W-1:0] u;
    u               = negative ? -signed'(U_W'(quo)) : signed'(U_W'(quo));
    echo.valid      = 1'b1;
    echo.zoom       = 1'b1;
    echo.key        = {pos, 5'(ZOOM_CENTRE)};
    echo.arrival    = echo.key + KEY_W'(u);
    echo.intensity  = intensity;
    echo.confidence = confidence;
    echo.sat        = sat;
    echo.walk_index = walk_index(intensity);
    return echo;
  endfunction

  // bin centre and echo time of a listed coarse-only echo
  function automatic echo_t list_echo(input list_entry_t entry, input logic valid);
    echo_t echo;
    echo.valid      = valid;
    echo.zoom       = 1'b0;
    echo.key        = {entry.bin, 8'(COARSE_CENTRE)};
    echo.arrival    = echo.key + KEY_W'(entry.u);
    echo.intensity  = entry.intensity;
    echo.confidence = entry.confidence;
    echo.sat        = entry.sat;
    echo.walk_index = walk_index(entry.intensity);
    return echo;
  endfunction

endpackage

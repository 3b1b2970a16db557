// ============================================================================
// bk_admit_pkg.sv : admission queue entry and local widths
// ============================================================================

package bk_admit_pkg;

  import bk_pkg::*;

  // ==========================================================================
  // Widths and limits
  // ==========================================================================

  localparam int QCNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int QPTR_W = $clog2(FIFO_DEPTH);
  localparam int KEPT_W = $clog2(CAP + 1);
  localparam int POOL_W = $clog2(SLOTS_PER_SHOT + 1);
  localparam int ENTRY_MAX = 3;  // entry records per channel and shot
  localparam int ITEM_MAX = 1 + ENTRY_MAX;
  localparam int ENTRY_WAIT = 8;  // cycles after a marker before finalization
  localparam int WAIT_W = $clog2(ENTRY_WAIT + 1);

  // unsigned forms for compares
  localparam logic [QCNT_W-1:0] DEPTH_Q = QCNT_W'(FIFO_DEPTH);
  localparam logic [KEPT_W-1:0] CAP_K = KEPT_W'(CAP);
  localparam logic [G_W-1:0] G_LIMIT = G_W'(G_MAX);
  localparam logic [WAIT_W-1:0] WAIT_DONE = WAIT_W'(ENTRY_WAIT);
  localparam logic [POOL_W-1:0] POOL_SLOTS = POOL_W'(SLOTS_PER_SHOT);
  localparam hbin_t SPAN_BIN = HBIN_W'(TR_SPAN_BASE);
  localparam hbin_t GATE_BIN = HBIN_W'(TR_GATE_BASE);
  localparam hbin_t ZOOM0_BIN = HBIN_W'(TR_ZENTRY_BASE);
  localparam hbin_t ZOOM1_BIN = HBIN_W'(TR_ZENTRY_BASE + ENTRY_SLOTS);
  localparam hbin_t ZOOM2_BIN = HBIN_W'(TR_ZENTRY_BASE + 2 * ENTRY_SLOTS);
  localparam hbin_t COARSE_BIN = HBIN_W'(TR_COARSE_BASE);

  // ==========================================================================
  // Queued event
  // ==========================================================================

  typedef struct packed {
    hbin_t bin;
    logic  bank;
    logic  slot;        // shot parity
    logic  guaranteed;
  } qent_t;

  typedef struct packed {
    hbin_t bin;
    logic  bank;
  } qdata_t;

  typedef struct packed {
    logic  bank;
    hbin_t bin;   // truncation-layout bin
  } tr_item_t;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_CURRENT = 2'd1,
    SLOT_ENDING  = 2'd2
  } slot_state_e;

endpackage

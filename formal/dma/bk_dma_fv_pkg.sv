// ============================================================================
// bk_dma_fv_pkg.sv : free inputs and ring states of DMA proofs
// ============================================================================

package bk_dma_fv_pkg;

  import bk_dma_pkg::*;

  // ==========================================================================
  // Free inputs
  // ==========================================================================

  // ring source and control
  typedef struct packed {
    logic                   src_valid;
    logic [AXI_DATA_W-1:0]  src_data;
    logic [JOB_BEATS_W-1:0] job_beats;
    job_info_t              job_info;
    logic                   job_waiting;
    logic                   run;
    logic                   halted;
    logic [RING_IDX_W-1:0]  owned;
    logic [AXI_ADDR_W-1:0]  desc_addr;
  } ring_free_t;

  // AXI4 subordinate
  typedef struct packed {
    logic                  awready;
    logic                  wready;
    logic [AXI_ID_W-1:0]   bid;
    logic [1:0]            bresp;
    logic                  bvalid;
    logic                  arready;
    logic [AXI_ID_W-1:0]   rid;
    logic [AXI_DATA_W-1:0] rdata;
    logic [1:0]            rresp;
    logic                  rlast;
    logic                  rvalid;
  } sub_free_t;

  // ==========================================================================
  // Ring engine states
  // ==========================================================================

  // intake and read-ahead states, as encoded in bk_dma_ring
  localparam logic [1:0] RING_DESC = 2'd1;
  localparam logic [1:0] RING_DATA = 2'd2;
  localparam logic [1:0] NEXT_EMPTY = 2'd0;
  localparam logic [1:0] NEXT_AR = 2'd1;
  localparam logic [1:0] NEXT_R = 2'd2;
  localparam logic [1:0] NEXT_FULL = 2'd3;

endpackage

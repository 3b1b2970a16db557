// ============================================================================
// bk_dma_pkg.sv : DMA, export and AXI constants of the host variant
// ============================================================================

package bk_dma_pkg;

  // The package covers both rings and the whole DMA register page, and a
  // module reads only the constants of its own part.
  /* verilator lint_off UNUSEDPARAM */

  // constants and fields aligned by hand
  // verilog_format: off

  // ==========================================================================
  // AXI4 manager
  // ==========================================================================

  localparam int AXI_ADDR_W  = 32;
  localparam int AXI_DATA_W  = 64;
  localparam int AXI_STRB_W  = AXI_DATA_W / 8;
  localparam int AXI_ID_W    = 1;
  localparam int BURST_MAX   = 16;
  localparam int BURST_LEN_W = 4;    // beats minus one
  localparam int BEAT_SHIFT  = 3;    // bytes per beat, log2
  localparam int PAGE_BEATS  = 512;  // beats in a 4 KB page
  localparam int PAGE_W      = 9;

  localparam logic [2:0] AXI_SIZE_8B = 3'b011;
  localparam logic [1:0] AXI_INCR    = 2'b01;
  localparam logic [3:0] AXI_CACHE   = 4'b0011;  // normal, non-cacheable, bufferable
  localparam logic [2:0] AXI_PROT    = 3'b010;   // unprivileged, non-secure, data
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Rings
  // ==========================================================================

  localparam int NUM_RINGS   = 2;
  localparam int RING_REC    = 0;
  localparam int RING_EXP    = 1;
  localparam int RING_IDX_W  = 16;
  localparam int JOB_BEATS_W = 16;
  localparam int JOB_DEPTH   = 4;    // jobs from descriptor use to write-back
  localparam int JOB_PTR_W   = 2;
  localparam int JOB_CNT_W   = 3;
  localparam int OUTSTANDING = 16;   // writes awaiting their response
  localparam int OUT_PTR_W   = 4;
  localparam int OUT_CNT_W   = 5;
  localparam int WQ_DEPTH    = 4;    // bursts addressed, data not yet sent
  localparam int WQ_PTR_W    = 2;
  localparam int WQ_CNT_W    = 3;
  localparam int DESC_SHIFT  = 4;    // 16-byte descriptors

  localparam logic [AXI_ADDR_W-1:0] STATUS_OFS = 32'd8;  // status word in a descriptor
  localparam int DONE_BIT    = 63;   // done flag of descriptor word 1

  typedef enum logic [2:0] {
    ERR_NONE  = 3'd0,
    ERR_DESC  = 3'd1,
    ERR_DATA  = 3'd2,
    ERR_WBACK = 3'd3,
    ERR_USED  = 3'd4,
    ERR_TOP   = 3'd5
  } err_src_e;

  // column and channel of a job, for the status word
  typedef struct packed {
    logic [4:0]  ch;
    logic [5:0]  col;
    logic [15:0] seq;
  } job_info_t;

  // written-back status word
  typedef struct packed {
    logic        done;
    logic        short_buf;
    logic        kind;
    logic [15:0] rsvd_hi;
    logic [4:0]  ch;
    logic [1:0]  rsvd_lo;
    logic [5:0]  col;
    logic [15:0] seq;
    logic [15:0] beats;
  } desc_status_t;

  // ==========================================================================
  // Export
  // ==========================================================================

  localparam int EXP_BEATS     = 416;   // 16 span, 16 gate, 384 bin pairs
  localparam int EXP_BUF_DEPTH = 1024;
  localparam int EXP_BUF_AW    = 10;
  // A job that the ring has not started still reserves all its words, and a
  // job is taken only below 609 reserved words, so at most two wait.
  localparam int EXP_JOBS_MAX  = 2;

  // export beat
  typedef struct packed {
    logic [4:0]  ch;
    logic [1:0]  seg;
    logic [8:0]  pair;
    logic [11:0] trunc_odd;
    logic [11:0] trunc_even;
    logic [11:0] hist_odd;
    logic [11:0] hist_even;
  } exp_beat_t;

  // ==========================================================================
  // DMA registers (byte addresses)
  // ==========================================================================

  localparam logic [3:0]  DMA_PAGE           = 4'h3;  // addresses 0x300..0x3FF

  localparam logic [11:0] REG_DMA_CTRL       = 12'h300;
  localparam logic [11:0] REG_DMA_STATUS     = 12'h304;
  localparam logic [11:0] REG_DMA_IRQ_RAW    = 12'h308;
  localparam logic [11:0] REG_DMA_IRQ_EN     = 12'h30C;
  localparam logic [11:0] REG_DMA_IRQ_STATUS = 12'h310;
  localparam logic [11:0] REG_REC_DROPS      = 12'h314;
  localparam logic [11:0] REG_EXP_DROPS      = 12'h318;
  localparam logic [11:0] REG_EXP_MASK       = 12'h31C;
  localparam logic [11:0] REG_REC_BASE       = 12'h320;
  localparam logic [11:0] REG_REC_SIZE       = 12'h324;
  localparam logic [11:0] REG_REC_HEAD       = 12'h328;
  localparam logic [11:0] REG_REC_TAIL       = 12'h32C;
  localparam logic [11:0] REG_EXP_BASE       = 12'h330;
  localparam logic [11:0] REG_EXP_SIZE       = 12'h334;
  localparam logic [11:0] REG_EXP_HEAD       = 12'h338;
  localparam logic [11:0] REG_EXP_TAIL       = 12'h33C;
  localparam logic [11:0] REG_REC_DESCS      = 12'h340;
  localparam logic [11:0] REG_EXP_DESCS      = 12'h344;

  // ring registers, offsets from the ring's BASE
  localparam logic [3:0]  RING_BASE_OFS      = 4'h0;
  localparam logic [3:0]  RING_SIZE_OFS      = 4'h4;
  localparam logic [3:0]  RING_HEAD_OFS      = 4'h8;
  localparam logic [3:0]  RING_TAIL_OFS      = 4'hC;

  // DMA_CTRL bits
  localparam int CTRL_REC_RUN     = 0;
  localparam int CTRL_EXP_RUN     = 1;
  localparam int CTRL_REC_RESTART = 8;
  localparam int CTRL_EXP_RESTART = 9;

  // DMA interrupt bits
  localparam int DMA_IRQ_W        = 7;
  localparam int DMA_IRQ_REC_DONE = 0;
  localparam int DMA_IRQ_REC_DROP = 1;
  localparam int DMA_IRQ_REC_ERR  = 2;
  localparam int DMA_IRQ_EXP_DONE = 4;
  localparam int DMA_IRQ_EXP_DROP = 5;
  localparam int DMA_IRQ_EXP_ERR  = 6;
  localparam logic [DMA_IRQ_W-1:0] DMA_IRQ_MASK = 7'b111_0111;

  // verilog_format: on

  /* verilator lint_on UNUSEDPARAM */

endpackage

// ============================================================================
// bk_dma_owner_fv.sv : a ring writes only descriptors it owns
// ============================================================================

module bk_dma_owner_fv
  import bk_pkg::*;
  import bk_dma_pkg::*;
  import bk_dma_fv_pkg::*;
#(
    parameter int RING_MAX = 4,
    parameter int RING = RING_REC
) (
    input logic i_clk,

    // software, register writes and descriptor rewrites
    input logic                  i_reg_req,
    input logic [REG_ADDR_W-1:0] i_reg_addr,
    input logic [          31:0] i_reg_wdata,
    input logic [  RING_MAX-1:0] i_rearm,
    input logic [  RING_MAX-1:0] i_armed_init,
    input logic                  i_landed,

    // job source, whose data cannot steer a write
    input logic                   i_src_valid,
    input logic [JOB_BEATS_W-1:0] i_job_beats,
    input logic                   i_job_waiting,

    // subordinate
    input logic                  i_awready,
    input logic                  i_wready,
    input logic [           1:0] i_bresp,
    input logic                  i_bvalid,
    input logic                  i_arready,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,
    input logic                  i_rvalid
);

  localparam int SLOT_W = $clog2(RING_MAX);
  localparam int DIST_W = SLOT_W + 1;
  localparam int PEND_W = 5;

  // response queue of the ring engines, smaller than in the product
  localparam int OQ_DEPTH = 4;
  localparam int OQ_PTR_W = 2;
  localparam int OQ_CNT_W = 3;
  localparam int BEAT_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int OTHER = NUM_RINGS - 1 - RING;
  localparam logic [AXI_ID_W-1:0] RING_ID = AXI_ID_W'(RING);
  localparam logic [REG_ADDR_W-1:0] REG_BASE = (RING == RING_REC) ? REG_REC_BASE : REG_EXP_BASE;
  localparam logic [REG_ADDR_W-1:0] REG_SIZE = (RING == RING_REC) ? REG_REC_SIZE : REG_EXP_SIZE;
  localparam logic [REG_ADDR_W-1:0] REG_TAIL = (RING == RING_REC) ? REG_REC_TAIL : REG_EXP_TAIL;
  localparam int RUN_BIT = (RING == RING_REC) ? CTRL_REC_RUN : CTRL_EXP_RUN;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  bk_dma_reset_fv u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

  // ==========================================================================
  // Design, the other ring idle
  // ==========================================================================

  logic     [ NUM_RINGS-1:0]                  run;
  logic     [ NUM_RINGS-1:0]                  halted;
  logic     [ NUM_RINGS-1:0][ RING_IDX_W-1:0] owned;
  logic     [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] desc_addr;
  logic     [           0:0]                  exp_mask;
  logic     [          31:0]                  reg_rdata;
  logic                                       reg_err;
  logic                                       irq;

  logic                                       src_ready;
  logic                                       job_start;
  logic     [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] jobs_ahead;
  logic     [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] claimed;
  logic                                       busy;
  logic                                       head_adv;
  logic                                       done;
  logic     [           1:0]                  drops;
  logic                                       err;
  err_src_e                                   err_src;
  logic     [           1:0]                  err_resp;

  logic     [ NUM_RINGS-1:0]                  ar_valid;
  logic     [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] ar_addr;
  logic     [ NUM_RINGS-1:0]                  ar_ready;
  logic     [ NUM_RINGS-1:0]                  r_valid;
  logic     [AXI_DATA_W-1:0]                  r_data;
  logic     [           1:0]                  r_resp;
  logic                                       r_last;
  logic     [ NUM_RINGS-1:0]                  aw_valid;
  logic     [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] aw_addr;
  logic     [ NUM_RINGS-1:0][BURST_LEN_W-1:0] aw_len;
  logic     [ NUM_RINGS-1:0]                  aw_ready;
  logic     [ NUM_RINGS-1:0]                  w_valid;
  logic     [ NUM_RINGS-1:0][ AXI_DATA_W-1:0] w_data;
  logic     [ NUM_RINGS-1:0]                  w_last;
  logic     [ NUM_RINGS-1:0]                  w_ready;
  logic     [ NUM_RINGS-1:0]                  b_valid;
  logic     [           1:0]                  b_resp;

  logic     [  AXI_ID_W-1:0]                  awid;
  logic     [AXI_ADDR_W-1:0]                  awaddr;
  logic     [           7:0]                  awlen;
  logic     [           2:0]                  awsize;
  logic     [           1:0]                  awburst;
  logic                                       awlock;
  logic     [           3:0]                  awcache;
  logic     [           2:0]                  awprot;
  logic                                       awvalid;
  logic     [AXI_DATA_W-1:0]                  wdata;
  logic     [AXI_STRB_W-1:0]                  wstrb;
  logic                                       wlast;
  logic                                       wvalid;
  logic                                       bready;
  logic     [  AXI_ID_W-1:0]                  arid;
  logic     [AXI_ADDR_W-1:0]                  araddr;
  logic     [           7:0]                  arlen;
  logic     [           2:0]                  arsize;
  logic     [           1:0]                  arburst;
  logic                                       arlock;
  logic     [           3:0]                  arcache;
  logic     [           2:0]                  arprot;
  logic                                       arvalid;
  logic                                       rready;

  logic                                       unused_outputs;
  assign unused_outputs = ^{
    owned[OTHER], desc_addr[OTHER], exp_mask, reg_rdata, reg_err, irq, job_start, done,
    drops,
    err_resp, r_valid[OTHER], b_valid[OTHER], ar_ready[OTHER], aw_ready[OTHER],
    w_ready[OTHER], run[OTHER], halted[OTHER], awsize, awburst, awlock, awcache,
    awprot, wdata, wstrb, arlen, arsize, arburst, arlock, arcache, arprot
  };

  // events of the checked ring, none from the other
  logic     [NUM_RINGS-1:0]      busy_all;
  logic     [NUM_RINGS-1:0]      head_adv_all;
  logic     [NUM_RINGS-1:0]      done_all;
  logic     [NUM_RINGS-1:0][1:0] drops_all;
  logic     [NUM_RINGS-1:0]      err_all;
  err_src_e [NUM_RINGS-1:0]      err_src_all;
  logic     [NUM_RINGS-1:0][1:0] err_resp_all;

  always_comb begin
    busy_all           = '0;
    head_adv_all       = '0;
    done_all           = '0;
    drops_all          = '0;
    err_all            = '0;
    err_src_all        = '{default: ERR_NONE};
    err_resp_all       = '0;
    busy_all[RING]     = busy;
    head_adv_all[RING] = head_adv;
    done_all[RING]     = done;
    drops_all[RING]    = drops;
    err_all[RING]      = err;
    err_src_all[RING]  = err_src;
    err_resp_all[RING] = err_resp;
  end

  bk_dma_regs #(
      .NUM_CH(1)
  ) u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_reg_req    (i_reg_req),
      .i_reg_write  (1'b1),
      .i_reg_addr   (i_reg_addr),
      .i_reg_wdata  (i_reg_wdata),
      .i_reg_strb   (4'hF),
      .o_reg_rdata  (reg_rdata),
      .o_reg_err    (reg_err),
      .o_irq        (irq),
      .o_run        (run),
      .o_halted     (halted),
      .o_owned      (owned),
      .i_ahead      (jobs_ahead),
      .i_claimed    (claimed),
      .o_desc_addr  (desc_addr),
      .o_exp_mask   (exp_mask),
      .i_busy       (busy_all),
      .i_head_adv   (head_adv_all),
      .i_done       (done_all),
      .i_drops      (drops_all),
      .i_err        (err_all),
      .i_err_src    (err_src_all),
      .i_err_resp   (err_resp_all),
      .i_exp_refused(1'b0)
  );

  bk_dma_ring #(
      .KIND     (1'(RING)),
      .OUT_DEPTH(OQ_DEPTH)
  ) u_ring (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_src_valid  (i_src_valid),
      .i_src_data   ('0),
      .o_src_ready  (src_ready),
      .i_job_beats  (i_job_beats),
      .i_job_info   ('0),
      .i_job_waiting(i_job_waiting),
      .o_job_start  (job_start),
      .i_run        (run[RING]),
      .i_halted     (halted[RING]),
      .i_owned      (owned[RING]),
      .i_desc_addr  (desc_addr[RING]),
      .o_ahead      (jobs_ahead[RING]),
      .o_claimed    (claimed[RING]),
      .o_busy       (busy),
      .o_head_adv   (head_adv),
      .o_done       (done),
      .o_drops      (drops),
      .o_err        (err),
      .o_err_src    (err_src),
      .o_err_resp   (err_resp),
      .o_ar_valid   (ar_valid[RING]),
      .o_ar_addr    (ar_addr[RING]),
      .i_ar_ready   (ar_ready[RING]),
      .i_r_valid    (r_valid[RING]),
      .i_r_data     (r_data),
      .i_r_resp     (r_resp),
      .i_r_last     (r_last),
      .o_aw_valid   (aw_valid[RING]),
      .o_aw_addr    (aw_addr[RING]),
      .o_aw_len     (aw_len[RING]),
      .i_aw_ready   (aw_ready[RING]),
      .o_w_valid    (w_valid[RING]),
      .o_w_data     (w_data[RING]),
      .o_w_last     (w_last[RING]),
      .i_w_ready    (w_ready[RING]),
      .i_b_valid    (b_valid[RING]),
      .i_b_resp     (b_resp)
  );

  assign jobs_ahead[OTHER] = '0;
  assign claimed[OTHER]    = '0;
  assign ar_valid[OTHER] = 1'b0;
  assign ar_addr[OTHER] = '0;
  assign aw_valid[OTHER] = 1'b0;
  assign aw_addr[OTHER] = '0;
  assign aw_len[OTHER] = '0;
  assign w_valid[OTHER] = 1'b0;
  assign w_data[OTHER] = '0;
  assign w_last[OTHER] = 1'b0;

  bk_dma_axi u_axi (
      .i_clk     (i_clk),
      .i_rst_n   (rst_n),
      .i_ar_valid(ar_valid),
      .i_ar_addr (ar_addr),
      .o_ar_ready(ar_ready),
      .o_r_valid (r_valid),
      .o_r_data  (r_data),
      .o_r_resp  (r_resp),
      .o_r_last  (r_last),
      .i_aw_valid(aw_valid),
      .i_aw_addr (aw_addr),
      .i_aw_len  (aw_len),
      .o_aw_ready(aw_ready),
      .i_w_valid (w_valid),
      .i_w_data  (w_data),
      .i_w_last  (w_last),
      .o_w_ready (w_ready),
      .o_b_valid (b_valid),
      .o_b_resp  (b_resp),
      .o_awid    (awid),
      .o_awaddr  (awaddr),
      .o_awlen   (awlen),
      .o_awsize  (awsize),
      .o_awburst (awburst),
      .o_awlock  (awlock),
      .o_awcache (awcache),
      .o_awprot  (awprot),
      .o_awvalid (awvalid),
      .i_awready (i_awready),
      .o_wdata   (wdata),
      .o_wstrb   (wstrb),
      .o_wlast   (wlast),
      .o_wvalid  (wvalid),
      .i_wready  (i_wready),
      .i_bid     (RING_ID),
      .i_bresp   (i_bresp),
      .i_bvalid  (i_bvalid),
      .o_bready  (bready),
      .o_arid    (arid),
      .o_araddr  (araddr),
      .o_arlen   (arlen),
      .o_arsize  (arsize),
      .o_arburst (arburst),
      .o_arlock  (arlock),
      .o_arcache (arcache),
      .o_arprot  (arprot),
      .o_arvalid (arvalid),
      .i_arready (i_arready),
      .i_rid     (RING_ID),
      .i_rdata   (i_rdata),
      .i_rresp   (i_rresp),
      .i_rlast   (i_rlast),
      .i_rvalid  (i_rvalid),
      .o_rready  (rready)
  );

  // ==========================================================================
  // Subordinate bookkeeping
  // ==========================================================================

  // Bursts addressed with their data incomplete, bursts whose data are
  // complete ahead of their address, and complete bursts owed a response.
  logic [PEND_W-1:0] w_open_r;
  logic [PEND_W-1:0] w_ahead_r;
  logic [PEND_W-1:0] b_owed_r;
  logic              burst_done;
  logic [PEND_W-1:0] r_owed_r;
  logic              r_second_r;
  logic              aw_take;
  logic              w_end;
  logic              ar_take;
  logic              b_take;
  logic              r_take;

  assign aw_take    = awvalid && i_awready;
  assign w_end      = wvalid && i_wready && wlast;
  assign ar_take    = arvalid && i_arready;
  assign b_take     = i_bvalid && bready;
  assign r_take     = i_rvalid && rready;
  assign burst_done = (w_end && (w_open_r != '0)) || (aw_take && ((w_ahead_r != '0) || w_end));

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      w_open_r   <= '0;
      w_ahead_r  <= '0;
      b_owed_r   <= '0;
      r_owed_r   <= '0;
      r_second_r <= 1'b0;
    end else begin
      if (aw_take && !w_end && (w_ahead_r == '0)) begin
        w_open_r <= w_open_r + 1'b1;
      end else if (w_end && !aw_take && (w_open_r != '0)) begin
        w_open_r <= w_open_r - 1'b1;
      end
      if (w_end && !aw_take && (w_open_r == '0)) begin
        w_ahead_r <= w_ahead_r + 1'b1;
      end else if (aw_take && !w_end && (w_ahead_r != '0)) begin
        w_ahead_r <= w_ahead_r - 1'b1;
      end
      if (burst_done != b_take) begin
        b_owed_r <= burst_done ? b_owed_r + 1'b1 : b_owed_r - 1'b1;
      end
      if (ar_take != (r_take && i_rlast)) begin
        r_owed_r <= ar_take ? r_owed_r + 1'b1 : r_owed_r - 1'b1;
      end
      if (r_take) begin
        r_second_r <= !i_rlast;
      end
    end
  end

  // ==========================================================================
  // Software's view of the ring
  // ==========================================================================

  // Ownership of each descriptor as the interface defines it, kept apart
  // from the DMA registers: handed over when TAIL moves over it, returned
  // when its write-back response advances HEAD.
  logic                              sw_run_r;
  logic [          31:4]             sw_base_r;
  logic [RING_IDX_W-1:0]             sw_size_r;
  logic [    SLOT_W-1:0]             sw_tail_r;
  logic [  RING_MAX-1:0]             owns_r;
  logic [  RING_MAX-1:0]             armed_r;

  logic                              ctrl_wr;
  logic                              base_wr;
  logic                              size_wr;
  logic                              tail_wr;
  logic                              ring_idle;
  logic [    SLOT_W-1:0]             tail_new;
  logic [  RING_MAX-1:0]             moved;
  logic [  RING_MAX-1:0][DIST_W-1:0] dist_slot;
  logic [    DIST_W-1:0]             dist_tail;
  logic [  RING_MAX-1:0]             in_ring;

  assign ctrl_wr   = i_reg_req && (i_reg_addr == REG_DMA_CTRL);
  assign ring_idle = !sw_run_r && !busy;
  assign base_wr   = i_reg_req && (i_reg_addr == REG_BASE) && ring_idle;
  assign size_wr   = i_reg_req && (i_reg_addr == REG_SIZE) && ring_idle;
  assign tail_wr   = i_reg_req && (i_reg_addr == REG_TAIL) && (i_reg_wdata < 32'(sw_size_r));
  assign tail_new  = i_reg_wdata[SLOT_W-1:0];

  // forward distance from the old TAIL, modulo SIZE
  function automatic logic [DIST_W-1:0] ahead(input logic [SLOT_W-1:0] from,
                                              input logic [SLOT_W-1:0] to);
    if (to >= from) begin
      return DIST_W'(to) - DIST_W'(from);
    end
    return DIST_W'(to) + DIST_W'(sw_size_r) - DIST_W'(from);
  endfunction

  always_comb begin
    dist_tail = ahead(sw_tail_r, tail_new);
    for (int n = 0; n < RING_MAX; n++) begin
      in_ring[n]   = RING_IDX_W'(n) < sw_size_r;
      dist_slot[n] = ahead(sw_tail_r, SLOT_W'(n));
      moved[n]     = tail_wr && in_ring[n] && (dist_slot[n] < dist_tail);
    end
  end

  // Each descriptor as last read, word 0 holding the buffer and word 1 its
  // length. It may be written only if both beats were OKAY, its done flag
  // was clear and its buffer ends at or below the top of memory.
  logic [    SLOT_W-1:0]             rd_slot_r;
  logic                              rd_ok_r;
  logic [    BEAT_W-1:0]             rd_buf_r;
  logic [  RING_MAX-1:0]             desc_ok_r;
  logic [  RING_MAX-1:0][BEAT_W-1:0] desc_buf_r;
  logic [  RING_MAX-1:0][BEAT_W-1:0] desc_len_r;
  logic [AXI_ADDR_W-1:0]             ar_offset;
  logic [      BEAT_W:0]             rd_end;
  logic [    SLOT_W-1:0]             head_slot;
  logic                              landed;

  assign ar_offset = araddr - {sw_base_r, 4'h0};
  assign rd_end    = {1'b0, rd_buf_r} + {1'b0, i_rdata[AXI_ADDR_W-1:BEAT_SHIFT]};
  assign head_slot = u_regs.head_r[RING][SLOT_W-1:0];
  assign landed    = head_adv || (err && (err_src == ERR_WBACK) && i_landed);

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      sw_run_r  <= 1'b0;
      sw_base_r <= '0;
      sw_size_r <= '0;
      sw_tail_r <= '0;
      owns_r    <= '0;
      armed_r   <= i_armed_init;
      desc_ok_r <= '0;
      rd_ok_r   <= 1'b0;
    end else begin
      if (ctrl_wr) begin
        sw_run_r <= i_reg_wdata[RUN_BIT];
      end

      // a new ring starts empty, over descriptors of any content
      if (base_wr || size_wr) begin
        sw_tail_r <= '0;
        owns_r    <= '0;
        armed_r   <= i_armed_init;
        if (base_wr) begin
          sw_base_r <= i_reg_wdata[31:4];
        end
        if (size_wr) begin
          sw_size_r <= i_reg_wdata[RING_IDX_W-1:0];
        end
      end else begin
        if (tail_wr) begin
          sw_tail_r <= tail_new;
        end
        for (int n = 0; n < RING_MAX; n++) begin
          if (moved[n]) begin
            owns_r[n] <= 1'b1;
          end else if (head_adv && (head_slot == SLOT_W'(n))) begin
            owns_r[n] <= 1'b0;
          end
          if (i_rearm[n]) begin
            armed_r[n] <= 1'b1;
          end else if (landed && (head_slot == SLOT_W'(n))) begin
            armed_r[n] <= 1'b0;
          end
        end
      end

      if (r_take && !i_rlast) begin
        rd_ok_r <= (i_rresp == RESP_OKAY);
      end
      if (r_take && i_rlast) begin
        desc_ok_r[rd_slot_r] <= rd_ok_r && (i_rresp == RESP_OKAY) && armed_r[rd_slot_r] &&
                                (rd_end <= (BEAT_W + 1)'(1 << BEAT_W));
      end
    end

    if (ar_take) begin
      rd_slot_r <= ar_offset[DESC_SHIFT+:SLOT_W];
    end
    if (r_take && !i_rlast) begin
      rd_buf_r <= i_rdata[AXI_ADDR_W-1:BEAT_SHIFT];
    end
    if (r_take && i_rlast) begin
      desc_buf_r[rd_slot_r] <= rd_buf_r;
      desc_len_r[rd_slot_r] <= i_rdata[AXI_ADDR_W-1:BEAT_SHIFT];
    end
  end

  // ==========================================================================
  // Assumptions, software rules, subordinate and source stream
  // ==========================================================================

  logic                   src_hold_r;
  logic [JOB_BEATS_W-1:0] job_beats_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      src_hold_r <= 1'b0;
    end else begin
      src_hold_r <= i_src_valid && !src_ready;
    end
    job_beats_r <= i_job_beats;
  end

  always_comb begin
    // a ring of at most RING_MAX descriptors
    assume (!size_wr || (i_reg_wdata <= 32'(RING_MAX)));

    // TAIL moves only over descriptors that HEAD has passed, never onto HEAD
    for (int n = 0; n < RING_MAX; n++) begin
      assume (!moved[n] || !owns_r[n]);
    end
    assume (!tail_wr || (dist_tail == '0) || ((~owns_r & ~moved & in_ring) != '0));

    // word 1 is rewritten only in a descriptor software holds, or in the
    // one at HEAD of a halted ring before its restart
    for (int n = 0; n < RING_MAX; n++) begin
      assume (!i_rearm[n] || !owns_r[n] || (halted[RING] && !busy));
    end

    // AXI4 responses for requests taken, reads of two beats
    assume (!i_bvalid || (b_owed_r != '0));
    assume (!i_rvalid || (r_owed_r != '0));
    assume (!i_rvalid || (i_rlast == r_second_r));

    // the done flag as it is in memory
    if (i_rvalid && i_rlast) begin
      assume (i_rdata[DONE_BIT] == !armed_r[rd_slot_r]);
    end

    // a source beat stays offered, unchanged, until it is taken
    assume (!i_src_valid || (i_job_beats != '0));
    if (src_hold_r) begin
      assume (i_src_valid);
      assume (i_job_beats == job_beats_r);
    end
  end

  // ==========================================================================
  // Writes only to an owned descriptor and its buffer
  // ==========================================================================

  logic [    BEAT_W:0] aw_first;
  logic [    BEAT_W:0] aw_end;
  logic [RING_MAX-1:0] aw_in_buffer;
  logic [RING_MAX-1:0] aw_is_status;
  logic [RING_MAX-1:0] aw_allowed;
  logic                ar_in_ring;

  assign aw_first = {1'b0, awaddr[AXI_ADDR_W-1:BEAT_SHIFT]};
  assign aw_end = aw_first + (BEAT_W + 1)'(awlen) + 1'b1;
  assign ar_in_ring = (ar_offset[DESC_SHIFT-1:0] == '0) &&
                      (ar_offset < (AXI_ADDR_W'(sw_size_r) << DESC_SHIFT));

  always_comb begin
    for (int n = 0; n < RING_MAX; n++) begin
      aw_in_buffer[n] = (awaddr[BEAT_SHIFT-1:0] == '0) && (aw_first >= {1'b0, desc_buf_r[n]}) &&
                        (aw_end <= {1'b0, desc_buf_r[n]} + {1'b0, desc_len_r[n]});
      aw_is_status[n] = (awaddr == {sw_base_r, 4'h0} + (AXI_ADDR_W'(n) << DESC_SHIFT) +
                        STATUS_OFS) && (awlen == '0);
      aw_allowed[n]   = in_ring[n] && owns_r[n] && desc_ok_r[n] &&
                        (aw_in_buffer[n] || aw_is_status[n]);
    end
  end

  always_comb begin
    if (rst_n) begin
`ifndef DMA_NO_READ
      // a descriptor is read only inside the ring and while it is owned
      if (ar_take) begin
        assert (ar_in_ring && owns_r[ar_offset[DESC_SHIFT+:SLOT_W]]);
      end
`endif
`ifndef DMA_NO_WRITE
      // every write goes to a descriptor still owned and read with its done
      // flag clear, either into its buffer or to its status word
      if (aw_take) begin
        assert (aw_allowed != '0);
      end
`endif
    end
  end

  // a job written back in a ring of two, a job of several bursts, a
  // descriptor found still marked done, one whose buffer passes the top of
  // memory, and a write-back overlapping the data of the next job
  always_comb begin
    if (rst_n) begin
      cover (head_adv && (sw_size_r == RING_IDX_W'(2)));
      cover (aw_take && (awlen != '0) && (u_ring.aw_left_r != '0));
      cover (err && (err_src == ERR_USED));
      cover (err && (err_src == ERR_TOP));
      cover (head_adv && (2'(u_ring.state_r) == 2'd2));
    end
  end

`ifndef DMA_NO_LEMMAS
  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  // The ring's burst and response queues against the port and the
  // subordinate, the descriptor read ahead at HEAD plus the jobs in flight,
  // and each job against the descriptor it was read from.
  localparam int TOTAL_W = 6;
  localparam int BEATS_W = JOB_BEATS_W + 2;

  logic [RING_IDX_W-1:0]              head;
  logic [    SLOT_W-1:0]              tail_slot;
  logic [    DIST_W-1:0]              dist_owned;
  logic [  RING_MAX-1:0]              in_owned;
  logic [           1:0]              state;
  logic [           1:0]              next;
  logic [ JOB_CNT_W-1:0]              jobs;
  logic [ JOB_PTR_W-1:0]              first_job;
  logic [ JOB_PTR_W-1:0]              data_job;
  logic [AXI_ADDR_W-1:0]              next_offset;
  logic [    SLOT_W-1:0]              next_slot;
  logic [    DIST_W-1:0]              next_dist;
  logic [    DIST_W-1:0]              first_dist;
  logic [ JOB_DEPTH-1:0][ SLOT_W-1:0] job_slot;
  logic [    SLOT_W-1:0]              data_slot;
  logic [      BEAT_W:0]              data_first;
  logic [      BEAT_W:0]              data_limit;
  logic [      BEAT_W:0]              slice_first;
  logic [      BEAT_W:0]              slice_end;
  logic [   BEATS_W-1:0]              data_beats;
  logic [   TOTAL_W-1:0]              status_out;
  logic                               status_queued;
  logic                               status_answered;
  logic [ JOB_DEPTH-1:0][TOTAL_W-1:0] data_out;
  logic [           1:0]              wq_span;
  logic [  OQ_PTR_W-1:0]              oq_span;
  logic [           1:0]              job_span;
  logic [           1:0]              port_span;
  logic [  OQ_PTR_W-1:0]              oq_newest;
  logic [ JOB_PTR_W-1:0]              slice_job;
  logic [    SLOT_W-1:0]              slice_slot;

  assign head        = u_regs.head_r[RING];
  assign tail_slot   = sw_tail_r;
  assign state       = 2'(u_ring.state_r);
  assign next        = 2'(u_ring.next_r);
  assign jobs        = u_ring.job_cnt_r;
  assign first_job   = u_ring.job_rd_r;
  assign data_job    = u_ring.data_slot_r;
  assign next_offset = u_ring.next_desc_r - {sw_base_r, 4'h0};
  assign next_slot   = next_offset[DESC_SHIFT+:SLOT_W];
  assign wq_span     = u_ring.wq_wr_r - u_ring.wq_rd_r;
  assign oq_span     = u_ring.oq_wr_r - u_ring.oq_rd_r;
  assign job_span    = u_ring.job_wr_r - u_ring.job_rd_r;
  assign port_span   = u_axi.wq_wr_r - u_axi.wq_rd_r;
  assign oq_newest   = u_ring.oq_wr_r - 1'b1;
  assign slice_job   = u_ring.oq_r[oq_newest].slot;

  // a descriptor k places after another, modulo SIZE
  function automatic logic [SLOT_W-1:0] after(input logic [SLOT_W-1:0] from, input int k);
    logic [DIST_W:0] sum;
    sum = (DIST_W + 1)'(from) + (DIST_W + 1)'(unsigned'(k));
    if (sum >= (DIST_W + 1)'(sw_size_r)) begin
      sum = sum - (DIST_W + 1)'(sw_size_r);
    end
    return sum[SLOT_W-1:0];
  endfunction

  always_comb begin
    dist_owned = ahead(head[SLOT_W-1:0], tail_slot);
    next_dist  = ahead(head[SLOT_W-1:0], next_slot);
    for (int n = 0; n < RING_MAX; n++) begin
      in_owned[n] = in_ring[n] && (ahead(head[SLOT_W-1:0], SLOT_W'(n)) < dist_owned);
    end
    first_dist = (jobs == '0) ? '0 : ahead(head[SLOT_W-1:0], job_slot[first_job]);
  end

  // The ring's beat address wraps to 0 after a burst that ends exactly at
  // the top of memory, so the lemmas add the carry back.
  logic            carry_r;
  logic [BEAT_W:0] issued_end;
  logic [BEAT_W:0] carry_sum;

  assign carry_sum  = {1'b0, u_ring.buf_addr_r} + (BEAT_W + 1)'(u_ring.burst_beats);
  assign issued_end = {carry_r, u_ring.buf_addr_r};

  always_ff @(posedge i_clk) begin
    if (u_ring.use_ok) begin
      carry_r <= 1'b0;
    end else if (u_ring.aw_hs && u_ring.data_aw && carry_sum[BEAT_W]) begin
      carry_r <= 1'b1;
    end
  end

  // Descriptor of each job, recorded when the job takes it. An error that
  // retires jobs without moving HEAD leaves the later jobs further ahead.
  always_ff @(posedge i_clk) begin
    if (u_ring.use_ok) begin
      job_slot[u_ring.job_wr_r] <= next_slot;
    end
  end

  assign data_slot   = job_slot[data_job];
  assign slice_slot  = job_slot[slice_job];
  assign data_first  = {1'b0, desc_buf_r[data_slot]};
  assign data_limit  = {1'b0, desc_buf_r[data_slot]} + {1'b0, desc_len_r[data_slot]};

  assign slice_first = {1'b0, u_axi.aw_addr_r[AXI_ADDR_W-1:BEAT_SHIFT]};
  assign slice_end   = slice_first + (BEAT_W + 1)'(u_axi.aw_len_r) + 1'b1;

  always_comb begin
    data_beats    = '0;
    status_queued = 1'b0;
    for (int k = 0; k < WQ_DEPTH; k++) begin
      if (3'(unsigned'(k)) < u_ring.wq_cnt_r) begin
        if (u_ring.wq_r[u_ring.wq_rd_r+2'(unsigned'(k))].status) begin
          status_queued = 1'b1;
        end else begin
          data_beats = data_beats + BEATS_W'(u_ring.wq_r[u_ring.wq_rd_r+2'(unsigned'(k))].len) +
                       1'b1;
        end
      end
    end
    if ((u_ring.wq_cnt_r != '0) && !u_ring.wq_head.status) begin
      data_beats = data_beats - BEATS_W'(u_ring.w_beat_r);
    end

    status_answered = 1'b0;
    status_out      = '0;
    data_out        = '0;
    for (int k = 0; k < OQ_DEPTH; k++) begin
      if (OQ_CNT_W'(unsigned'(k)) < u_ring.oq_cnt_r) begin
        if (u_ring.oq_r[u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].status) begin
          status_out = status_out + 1'b1;
          if (OQ_CNT_W'(unsigned'(k)) < b_owed_r) begin
            status_answered = 1'b1;
          end
        end else begin
          for (int j = 0; j < JOB_DEPTH; j++) begin
            if (u_ring.oq_r[u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].slot == JOB_PTR_W'(unsigned'(j))) begin
              data_out[j] = data_out[j] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // registers against software's view
      assert (u_regs.run_r[RING] == sw_run_r);
      assert (u_regs.base_r[RING] == sw_base_r);
      assert (u_regs.size_r[RING] == sw_size_r);
      assert (u_regs.tail_r[RING] == RING_IDX_W'(sw_tail_r));
      assert (sw_size_r <= RING_IDX_W'(RING_MAX));
      if (sw_size_r == '0) begin
        assert (head == '0 && sw_tail_r == '0);
      end else begin
        assert (head < sw_size_r && RING_IDX_W'(sw_tail_r) < sw_size_r);
      end
      assert (owns_r == in_owned);
      for (int n = 0; n < RING_MAX; n++) begin
        if (desc_ok_r[n]) begin
          assert ({1'b0, desc_buf_r[n]} + {1'b0, desc_len_r[n]} <= (BEAT_W + 1)'(1 << BEAT_W));
        end
      end

      // port
      assert (u_axi.wq_cnt_r <= 3'(WQ_DEPTH));
      assert (port_span == u_axi.wq_cnt_r[1:0]);
      assert (w_open_r + PEND_W'(u_axi.aw_valid_r && (w_ahead_r == '0)) == PEND_W'(u_axi.wq_cnt_r));
      assert (w_open_r <= PEND_W'(WQ_DEPTH));
      assert (w_ahead_r <= PEND_W'(1));
      if (w_ahead_r != '0) begin
        assert (u_axi.aw_valid_r && (u_axi.wq_cnt_r == '0));
      end
      assert (!u_axi.aw_valid_r || (u_axi.aw_id_r == RING_ID));
      assert (!u_axi.ar_valid_r || (u_axi.ar_id_r == RING_ID));
      for (int k = 0; k < WQ_DEPTH; k++) begin
        if (3'(unsigned'(k)) < u_axi.wq_cnt_r) begin
          assert (u_axi.wq_r[u_axi.wq_rd_r+2'(unsigned'(k))].id == RING_ID);
        end
      end

      // ring queues
      assert (u_ring.wq_cnt_r <= 3'(WQ_DEPTH));
      assert (wq_span == u_ring.wq_cnt_r[1:0]);
      assert (u_ring.wq_cnt_r == u_axi.wq_cnt_r);
      assert (u_ring.oq_cnt_r <= OQ_CNT_W'(OQ_DEPTH));
      assert (oq_span == u_ring.oq_cnt_r[OQ_PTR_W-1:0]);
      assert (TOTAL_W'(u_ring.oq_cnt_r) ==
              TOTAL_W'(u_ring.wq_cnt_r) + TOTAL_W'(b_owed_r) + TOTAL_W'(w_ahead_r));
      if (u_ring.wq_cnt_r == '0) begin
        assert (u_ring.w_beat_r == '0);
      end else begin
        assert (u_ring.w_beat_r <= u_ring.wq_head.len);
      end
      for (int k = 0; k < WQ_DEPTH; k++) begin
        if (3'(unsigned'(k)) < u_ring.wq_cnt_r) begin
          assert (u_ring.wq_r[u_ring.wq_rd_r+2'(unsigned'(k))] ==
                  u_ring.oq_r[OQ_PTR_W'(u_ring.oq_rd_r + OQ_PTR_W'(b_owed_r) + OQ_PTR_W'(unsigned'(k)))]);
        end
      end
      for (int k = 0; k < OQ_DEPTH; k++) begin
        if ((OQ_CNT_W'(unsigned'(k)) < u_ring.oq_cnt_r) && u_ring.oq_r[u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].status)
        begin
          assert (u_ring.oq_r[u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].len == '0);
        end
      end
      if (u_ring.aw_wait_r) begin
        if (u_ring.aw_status_r) begin
          assert (u_ring.status_ok);
        end else begin
          assert (state == RING_DATA && u_ring.aw_left_r != '0 && u_ring.room);
        end
      end

      // the source owes the beats of the queued data bursts
      if (state == RING_DATA) begin
        assert (BEATS_W'(u_ring.src_left_r) == BEATS_W'(u_ring.aw_left_r) + data_beats);
      end else begin
        assert (data_beats == '0);
      end
      if (state == RING_DESC) begin
        assert (u_ring.src_left_r == u_ring.beats_r);
        assert (jobs != 3'(JOB_DEPTH));
        assert (first_dist + DIST_W'(jobs) < dist_owned);
      end

      // jobs in flight, one status write at most, answered only once sent
      assert (jobs <= 3'(JOB_DEPTH));
      assert (job_span == jobs[1:0]);
      assert (first_dist + DIST_W'(jobs) <= dist_owned);
      if ((jobs != '0) && !u_ring.drop_rest_r) begin
        assert (job_slot[first_job] == head[SLOT_W-1:0]);
      end
      if (!u_ring.stop_r) begin
        assert (first_dist == '0);
        assert (!u_ring.drop_rest_r);
      end
      assert (status_out == TOTAL_W'((jobs != '0) && u_ring.job_wb_r[first_job]));
      assert (!(status_queued && status_answered));
      if ((jobs != '0) && u_ring.job_wb_r[first_job]) begin
        assert (u_ring.job_pend_r[first_job] == '0);
        assert (u_ring.job_sent_r[first_job]);
      end
      if (state == RING_DATA) begin
        assert (jobs != '0);
        assert (data_job == JOB_PTR_W'(u_ring.job_wr_r - 1'b1));
        assert (!u_ring.job_sent_r[data_job]);
        assert (!u_ring.job_wb_r[data_job]);
        assert (issued_end >= data_first);
        assert (issued_end + (BEAT_W + 1)'(u_ring.aw_left_r) <= data_limit);
        assert (!carry_r || (u_ring.buf_addr_r == '0 && u_ring.aw_left_r == '0));
      end
      for (int j = 0; j < JOB_DEPTH; j++) begin
        assert (TOTAL_W'(u_ring.job_pend_r[j]) == data_out[j]);
        if (3'(JOB_PTR_W'(JOB_PTR_W'(unsigned'(j)) - first_job)) >= jobs) begin
          assert (u_ring.job_pend_r[j] == '0);
        end else begin
          assert (job_slot[j] == after(
              job_slot[first_job], int'(JOB_PTR_W'(JOB_PTR_W'(unsigned'(j)) - first_job))
          ));
          assert (in_ring[job_slot[j]]);
          assert (u_ring.job_desc_r[j] == {sw_base_r, 4'h0} +
                  (AXI_ADDR_W'(job_slot[j]) << DESC_SHIFT));
          assert (desc_ok_r[job_slot[j]]);
          assert (owns_r[job_slot[j]]);
          assert (!u_ring.job_failed_r[j] || u_ring.stop_r);
          if (JOB_PTR_W'(unsigned'(j)) != first_job) begin
            assert (!u_ring.job_wb_r[j]);
          end
        end
      end

      // the descriptor read ahead lies after the jobs in flight and is owned
      // while its read is on the bus
      assert (r_owed_r <= PEND_W'(1));
      assert (!r_second_r || (r_owed_r != '0));
      if (next == NEXT_EMPTY || next == NEXT_FULL) begin
        assert (!u_axi.ar_valid_r && r_owed_r == '0);
      end
      if (next != NEXT_EMPTY) begin
        assert (next_offset[DESC_SHIFT-1:0] == '0);
        assert (next_offset < (AXI_ADDR_W'(sw_size_r) << DESC_SHIFT));
        assert (next_dist >= first_dist + DIST_W'(jobs));
        if (!u_ring.next_stale_r && !u_ring.stop_r) begin
          assert (next_dist == DIST_W'(jobs));
        end
      end
      if (next == NEXT_AR || next == NEXT_R) begin
        assert (owns_r[next_slot]);
      end
      if (next == NEXT_AR) begin
        assert (!u_axi.ar_valid_r && r_owed_r == '0 && !u_ring.next_second_r);
      end
      if (next == NEXT_R) begin
        assert (u_axi.ar_valid_r != (r_owed_r != '0));
        assert (r_owed_r <= PEND_W'(1));
        if (u_axi.ar_valid_r) begin
          assert (u_axi.ar_addr_r == u_ring.next_desc_r && !u_ring.next_second_r);
        end else begin
          assert (rd_slot_r == next_slot);
          assert (u_ring.next_second_r == r_second_r);
        end
        if (u_ring.next_second_r) begin
          assert (rd_buf_r == u_ring.next_buf_r);
          assert (rd_ok_r == !u_ring.next_rerr_r);
        end
      end
      if (next == NEXT_FULL && !u_ring.next_stale_r && !u_ring.stop_r) begin
        assert (owns_r[next_slot]);
        assert (next_dist == DIST_W'(jobs));
        assert (desc_buf_r[next_slot] == u_ring.next_buf_r);
        assert (desc_len_r[next_slot] == u_ring.next_len_r);
        assert (desc_ok_r[next_slot] ==
                !(u_ring.next_rerr_r || u_ring.next_used_r || u_ring.next_top_r));
      end

      // The burst in the address slice is the newest. A data burst can outlast
      // the intake of its job, because its beats can all be sent before the
      // address is taken.
      if (u_axi.aw_valid_r) begin
        assert (u_ring.oq_cnt_r != '0);
        assert (u_axi.aw_len_r == u_ring.oq_r[oq_newest].len);
        if (u_ring.oq_r[oq_newest].status) begin
          assert (jobs != '0 && u_ring.job_wb_r[first_job]);
          assert (u_axi.aw_addr_r == u_ring.job_desc_r[first_job] + STATUS_OFS);
        end else begin
          assert (3'(JOB_PTR_W'(slice_job - first_job)) < jobs);
          assert (u_axi.aw_addr_r[BEAT_SHIFT-1:0] == '0);
          assert (slice_first >= {1'b0, desc_buf_r[slice_slot]});
          assert (slice_end <= {1'b0, desc_buf_r[slice_slot]} + {1'b0, desc_len_r[slice_slot]});
          if ((state == RING_DATA) && (slice_job == data_job)) begin
            assert (slice_end <= issued_end);
          end
        end
      end
    end
  end
`endif

endmodule

// ============================================================================
// bk_dma_wback_fv.sv : write-back order proof harness, two rings
// ============================================================================

module bk_dma_wback_fv
  import bk_dma_pkg::*;
#(
    // response queue of the ring engines, 16 in the product
    parameter int OQ_DEPTH = 4
) (
    input logic i_clk,

    // ring sources and control
    input logic      [NUM_RINGS-1:0]                  i_src_valid,
    input logic      [NUM_RINGS-1:0][ AXI_DATA_W-1:0] i_src_data,
    input logic      [NUM_RINGS-1:0][JOB_BEATS_W-1:0] i_job_beats,
    input job_info_t [NUM_RINGS-1:0]                  i_job_info,
    input logic      [NUM_RINGS-1:0]                  i_job_waiting,
    input logic      [NUM_RINGS-1:0]                  i_run,
    input logic      [NUM_RINGS-1:0]                  i_halted,
    input logic      [NUM_RINGS-1:0][ RING_IDX_W-1:0] i_owned,
    input logic      [NUM_RINGS-1:0][ AXI_ADDR_W-1:0] i_desc_addr,

    // subordinate
    input logic                  i_awready,
    input logic                  i_wready,
    input logic [  AXI_ID_W-1:0] i_bid,
    input logic [           1:0] i_bresp,
    input logic                  i_bvalid,
    input logic                  i_arready,
    input logic [  AXI_ID_W-1:0] i_rid,
    input logic [AXI_DATA_W-1:0] i_rdata,
    input logic [           1:0] i_rresp,
    input logic                  i_rlast,
    input logic                  i_rvalid
);

  localparam int ORDER_DEPTH = 8;
  localparam int ORDER_PTR_W = 3;
  localparam int ORDER_CNT_W = 4;
  localparam int PEND_W = 5;

  localparam int OQ_PTR_W = $clog2(OQ_DEPTH);
  localparam int OQ_CNT_W = $clog2(OQ_DEPTH + 1);

  // ==========================================================================
  // Reset
  // ==========================================================================

  // The proof starts from this initial value, which only the formal tools see.

  /* verilator lint_off PROCASSINIT */

  logic init_r = 1'b1;

  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  assign rst_n = !init_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // ==========================================================================
  // Design
  // ==========================================================================

  logic     [ NUM_RINGS-1:0]                  src_ready;
  logic     [ NUM_RINGS-1:0]                  job_start;
  logic     [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] ahead;
  logic     [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] claimed;
  logic     [ NUM_RINGS-1:0]                  busy;
  logic     [ NUM_RINGS-1:0]                  head_adv;
  logic     [ NUM_RINGS-1:0]                  done;
  logic     [ NUM_RINGS-1:0][            1:0] drops;
  logic     [ NUM_RINGS-1:0]                  err;
  err_src_e [ NUM_RINGS-1:0]                  err_src;
  logic     [ NUM_RINGS-1:0][            1:0] err_resp;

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
  assign unused_outputs = ^{ahead, claimed, busy, done, drops, err, err_src, err_resp};

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    bk_dma_ring #(
        .KIND     (1'(r)),
        .OUT_DEPTH(OQ_DEPTH)
    ) u_ring (
        .i_clk        (i_clk),
        .i_rst_n      (rst_n),
        .i_src_valid  (i_src_valid[r]),
        .i_src_data   (i_src_data[r]),
        .o_src_ready  (src_ready[r]),
        .i_job_beats  (i_job_beats[r]),
        .i_job_info   (i_job_info[r]),
        .i_job_waiting(i_job_waiting[r]),
        .o_job_start  (job_start[r]),
        .i_run        (i_run[r]),
        .i_halted     (i_halted[r]),
        .i_owned      (i_owned[r]),
        .i_desc_addr  (i_desc_addr[r]),
        .o_ahead      (ahead[r]),
        .o_claimed    (claimed[r]),
        .o_busy       (busy[r]),
        .o_head_adv   (head_adv[r]),
        .o_done       (done[r]),
        .o_drops      (drops[r]),
        .o_err        (err[r]),
        .o_err_src    (err_src[r]),
        .o_err_resp   (err_resp[r]),
        .o_ar_valid   (ar_valid[r]),
        .o_ar_addr    (ar_addr[r]),
        .i_ar_ready   (ar_ready[r]),
        .i_r_valid    (r_valid[r]),
        .i_r_data     (r_data),
        .i_r_resp     (r_resp),
        .i_r_last     (r_last),
        .o_aw_valid   (aw_valid[r]),
        .o_aw_addr    (aw_addr[r]),
        .o_aw_len     (aw_len[r]),
        .i_aw_ready   (aw_ready[r]),
        .o_w_valid    (w_valid[r]),
        .o_w_data     (w_data[r]),
        .o_w_last     (w_last[r]),
        .i_w_ready    (w_ready[r]),
        .i_b_valid    (b_valid[r]),
        .i_b_resp     (b_resp)
    );
  end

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
      .i_bid     (i_bid),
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
      .i_rid     (i_rid),
      .i_rdata   (i_rdata),
      .i_rresp   (i_rresp),
      .i_rlast   (i_rlast),
      .i_rvalid  (i_rvalid),
      .o_rready  (rready)
  );

  // ==========================================================================
  // Subordinate bookkeeping
  // ==========================================================================

  // IDs of the accepted write bursts whose data are not complete, in data
  // order, the bursts whose data are complete before their address, and per
  // ID the complete bursts owed a response and the reads still owed. Write
  // data may come ahead of their address.
  logic [ORDER_DEPTH-1:0][AXI_ID_W-1:0] order_r;
  logic [ORDER_PTR_W-1:0]               order_wr_r;
  logic [ORDER_PTR_W-1:0]               order_rd_r;
  logic [ORDER_CNT_W-1:0]               order_cnt_r;
  logic [ORDER_CNT_W-1:0]               ahead_r;
  logic                                 order_push;
  logic                                 order_pop;
  logic                                 burst_done;
  logic [   AXI_ID_W-1:0]               done_id;
  logic [  NUM_RINGS-1:0][  PEND_W-1:0] b_owed_r;
  logic [  NUM_RINGS-1:0][  PEND_W-1:0] r_owed_r;
  logic [  NUM_RINGS-1:0]               r_second_r;
  logic                                 aw_take;
  logic                                 w_take;
  logic                                 w_end;
  logic                                 ar_take;
  logic                                 b_take;
  logic                                 r_take;

  assign aw_take = awvalid && i_awready;
  assign w_take  = wvalid && i_wready;
  assign w_end   = w_take && wlast;
  assign ar_take = arvalid && i_arready;
  assign b_take  = i_bvalid && bready;
  assign r_take  = i_rvalid && rready;

  // A burst is complete once both its address and its last beat are taken.
  // An address taken while data wait ahead belongs to the oldest of them.
  assign order_pop  = w_end && (order_cnt_r != '0);
  assign order_push = aw_take && (ahead_r == '0) && ((order_cnt_r != '0) || !w_end);
  assign burst_done = order_pop || (aw_take && ((ahead_r != '0) || w_end));
  assign done_id    = order_pop ? order_r[order_rd_r] : awid;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      order_wr_r  <= '0;
      order_rd_r  <= '0;
      order_cnt_r <= '0;
      ahead_r     <= '0;
      b_owed_r    <= '0;
      r_owed_r    <= '0;
      r_second_r  <= '0;
    end else begin
      if (order_push) begin
        order_r[order_wr_r] <= awid;
        order_wr_r          <= order_wr_r + 1'b1;
      end
      if (order_pop) begin
        order_rd_r <= order_rd_r + 1'b1;
      end
      if (order_push != order_pop) begin
        order_cnt_r <= order_push ? order_cnt_r + 1'b1 : order_cnt_r - 1'b1;
      end
      if (w_end && !aw_take && (order_cnt_r == '0)) begin
        ahead_r <= ahead_r + 1'b1;
      end else if (aw_take && !w_end && (ahead_r != '0)) begin
        ahead_r <= ahead_r - 1'b1;
      end

      for (int r = 0; r < NUM_RINGS; r++) begin
        if ((burst_done && done_id == AXI_ID_W'(r)) != (b_take && i_bid == AXI_ID_W'(r))) begin
          b_owed_r[r] <= (b_take && i_bid == AXI_ID_W'(r)) ? b_owed_r[r] - 1'b1
                                                           : b_owed_r[r] + 1'b1;
        end
        if ((ar_take && arid == AXI_ID_W'(r)) != (r_take && i_rlast && i_rid == AXI_ID_W'(r))) begin
          r_owed_r[r] <= (ar_take && arid == AXI_ID_W'(r)) ? r_owed_r[r] + 1'b1
                                                           : r_owed_r[r] - 1'b1;
        end
        if (r_take && i_rid == AXI_ID_W'(r)) begin
          r_second_r[r] <= !i_rlast;
        end
      end
    end
  end

  // ==========================================================================
  // Assumptions, AXI4 subordinate and source streams
  // ==========================================================================

  // A response comes only for a burst whose data are complete, read data
  // only for an address taken, and every read has two beats.
  always_comb begin
    assume (!i_bvalid || (b_owed_r[i_bid] != '0));
    assume (!i_rvalid || (r_owed_r[i_rid] != '0));
    assume (!i_rvalid || (i_rlast == r_second_r[i_rid]));
    assume (order_cnt_r != ORDER_CNT_W'(ORDER_DEPTH));
    for (int r = 0; r < NUM_RINGS; r++) begin
      assume (!i_src_valid[r] || (i_job_beats[r] != '0));
    end
  end

  // A source beat stays offered, unchanged, until it is taken.
  logic      [NUM_RINGS-1:0]                  src_hold_r;
  logic      [NUM_RINGS-1:0][ AXI_DATA_W-1:0] src_data_r;
  logic      [NUM_RINGS-1:0][JOB_BEATS_W-1:0] job_beats_r;
  job_info_t [NUM_RINGS-1:0]                  job_info_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      src_hold_r <= '0;
    end else begin
      src_hold_r <= i_src_valid & ~src_ready;
    end
    src_data_r  <= i_src_data;
    job_beats_r <= i_job_beats;
    job_info_r  <= i_job_info;
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (src_hold_r[r]) begin
        assume (i_src_valid[r]);
        assume (i_src_data[r] == src_data_r[r]);
        assume (i_job_beats[r] == job_beats_r[r]);
        assume (i_job_info[r] == job_info_r[r]);
      end
    end
  end

  // ==========================================================================
  // Jobs and writes of each ring
  // ==========================================================================

  // The harness keeps each ring's jobs from the use of their descriptor to
  // their retirement, and the ring's writes awaiting a response in address
  // order. A data burst is counted against the newest job and a status write
  // against the oldest, and the assertions check both attributions.
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_track
    logic                                    accept;
    logic                                    accept_short;
    logic                                    drop;
    logic                                    status_aw;
    logic                                    data_aw;
    logic                                    aw_take_ring;
    logic                                    b_okay;
    logic                                    status_back;
    logic                                    data_back;
    logic                                    retire;
    logic [  JOB_BEATS_W:0]                  burst_beats;
    logic [  JOB_DEPTH-1:0]                  data_take_job;
    logic [  JOB_DEPTH-1:0]                  data_back_job;

    logic [  JOB_PTR_W-1:0]                  job_wr_r;
    logic [  JOB_PTR_W-1:0]                  job_rd_r;
    logic [  JOB_CNT_W-1:0]                  job_cnt_r;
    logic [  JOB_PTR_W-1:0]                  newest;
    logic [  JOB_PTR_W-1:0]                  oldest;
    logic [JOB_BEATS_W-1:0]                  intake_beats_r;
    logic [  JOB_DEPTH-1:0][ AXI_ADDR_W-1:0] desc_r;
    logic [  JOB_DEPTH-1:0][JOB_BEATS_W-1:0] unaddressed_r;
    logic [  JOB_DEPTH-1:0][   OQ_CNT_W-1:0] owed_r;
    logic [  JOB_DEPTH-1:0]                  failed_r;
    logic [  JOB_DEPTH-1:0]                  written_r;

    logic [   OQ_DEPTH-1:0]                  resp_status_r;
    logic [   OQ_DEPTH-1:0][  JOB_PTR_W-1:0] resp_job_r;
    logic [   OQ_PTR_W-1:0]                  resp_wr_r;
    logic [   OQ_PTR_W-1:0]                  resp_rd_r;
    logic [   OQ_CNT_W-1:0]                  resp_cnt_r;
    logic                                    resp_head_status;
    logic [  JOB_PTR_W-1:0]                  resp_head_job;

    // Events at the ring's port. Which burst is a status write is taken
    // from the ring's own marking.
    assign accept           = g_ring[r].u_ring.use_ok;
    assign accept_short     = g_ring[r].u_ring.use_short;
    assign drop             = g_ring[r].u_ring.ret_drop;
    assign status_aw        = aw_valid[r] && g_ring[r].u_ring.status_aw;
    assign data_aw          = aw_valid[r] && !g_ring[r].u_ring.status_aw;
    assign aw_take_ring     = aw_valid[r] && aw_ready[r];
    assign b_okay           = (b_resp == RESP_OKAY);
    assign resp_head_status = resp_status_r[resp_rd_r];
    assign resp_head_job    = resp_job_r[resp_rd_r];
    assign status_back      = b_valid[r] && resp_head_status;
    assign data_back        = b_valid[r] && !resp_head_status;
    assign retire           = status_back || drop;
    assign burst_beats      = (JOB_BEATS_W + 1)'(aw_len[r]) + 1'b1;
    assign newest           = job_wr_r - 1'b1;
    assign oldest           = job_rd_r;

    always_ff @(posedge i_clk) begin
      if (!rst_n) begin
        job_wr_r   <= '0;
        job_rd_r   <= '0;
        job_cnt_r  <= '0;
        resp_wr_r  <= '0;
        resp_rd_r  <= '0;
        resp_cnt_r <= '0;
      end else begin
        if (accept) begin
          job_wr_r <= job_wr_r + 1'b1;
        end
        if (retire) begin
          job_rd_r <= job_rd_r + 1'b1;
        end
        if (accept != retire) begin
          job_cnt_r <= accept ? job_cnt_r + 1'b1 : job_cnt_r - 1'b1;
        end

        if (aw_take_ring) begin
          resp_wr_r <= resp_wr_r + 1'b1;
        end
        if (b_valid[r]) begin
          resp_rd_r <= resp_rd_r + 1'b1;
        end
        if (aw_take_ring != b_valid[r]) begin
          resp_cnt_r <= aw_take_ring ? resp_cnt_r + 1'b1 : resp_cnt_r - 1'b1;
        end
      end
    end

    always_comb begin
      for (int j = 0; j < JOB_DEPTH; j++) begin
        data_take_job[j] = aw_take_ring && data_aw && (newest == JOB_PTR_W'(unsigned'(j)));
        data_back_job[j] = data_back && (resp_head_job == JOB_PTR_W'(unsigned'(j)));
      end
    end

    always_ff @(posedge i_clk) begin
      if (job_start[r]) begin
        intake_beats_r <= i_job_beats[r];
      end
      if (aw_take_ring) begin
        resp_status_r[resp_wr_r] <= status_aw;
        resp_job_r[resp_wr_r]    <= status_aw ? oldest : newest;
      end

      for (int j = 0; j < JOB_DEPTH; j++) begin
        if (accept && (job_wr_r == JOB_PTR_W'(unsigned'(j)))) begin
          desc_r[j]        <= g_ring[r].u_ring.next_desc_r;
          unaddressed_r[j] <= accept_short ? '0 : intake_beats_r;
          owed_r[j]        <= '0;
          failed_r[j]      <= 1'b0;
          written_r[j]     <= 1'b0;
        end else begin
          if (data_take_job[j]) begin
            unaddressed_r[j] <= unaddressed_r[j] - JOB_BEATS_W'(burst_beats);
          end
          if (data_take_job[j] != data_back_job[j]) begin
            owed_r[j] <= data_take_job[j] ? owed_r[j] + 1'b1 : owed_r[j] - 1'b1;
          end
          if (data_back_job[j] && !b_okay) begin
            failed_r[j] <= 1'b1;
          end
          if (aw_take_ring && status_aw && (oldest == JOB_PTR_W'(unsigned'(j)))) begin
            written_r[j] <= 1'b1;
          end
        end
      end
    end

    // ========================================================================
    // Write-back after the data of its job, retired in order
    // ========================================================================

    always_comb begin
      if (rst_n) begin
`ifndef DMA_NO_DATA
        // A status write goes to the descriptor of the oldest job, once, and
        // only after every data burst of that job has been addressed and
        // answered OKAY.
        assert (!status_aw || ((job_cnt_r != '0) && (aw_addr[r] == desc_r[oldest] + STATUS_OFS) &&
                               (aw_len[r] == '0) && (unaddressed_r[oldest] == '0) &&
                               (owed_r[oldest] == '0) && !failed_r[oldest] && !written_r[oldest]));

        // a data burst stays within the beats of the newest job
        assert (!data_aw || ((job_cnt_r != '0) && !written_r[newest] &&
                             (burst_beats <= {1'b0, unaddressed_r[newest]})));

        // a_status_after_data of bk_dma_ring
        assert (!g_ring[r].u_ring.status_aw ||
                (g_ring[r].u_ring.job_sent_r[g_ring[r].u_ring.ret] &&
                 (g_ring[r].u_ring.job_pend_r[g_ring[r].u_ring.ret] == '0) &&
                 !g_ring[r].u_ring.job_failed_r[g_ring[r].u_ring.ret]));
`endif
`ifndef DMA_NO_ORDER
        // A status response retires the oldest job, whose status write it
        // answers, and only an OKAY one advances HEAD.
        assert (!status_back || ((job_cnt_r != '0) && (resp_head_job == oldest) &&
                                 written_r[oldest]));
        assert (head_adv[r] == (status_back && b_okay));

        // a job is dropped only once quiet and before any status write
        assert (!drop || ((job_cnt_r != '0) && (owed_r[oldest] == '0) && !written_r[oldest]));

        // a_status_in_order of bk_dma_ring
        assert (!g_ring[r].u_ring.b_status ||
                ((g_ring[r].u_ring.job_cnt_r != '0) &&
                 g_ring[r].u_ring.job_wb_r[g_ring[r].u_ring.ret]));
`endif
      end
    end
  end

  // a status write while the next job's data are addressed, status writes
  // of both rings awaiting their responses, a status response while the
  // next job owes data responses, a failed status write, and a job dropped
  // after an error on its own data
  always_comb begin
    if (rst_n) begin
      cover (g_track[0].status_aw && (2'(g_ring[0].u_ring.state_r) == 2'd2));
      cover (g_track[0].written_r[g_track[0].oldest] && (g_track[0].job_cnt_r != '0) &&
             g_track[1].written_r[g_track[1].oldest] && (g_track[1].job_cnt_r != '0));
      cover (g_track[1].status_back && (g_track[1].owed_r[g_track[1].oldest+1'b1] != '0));
      cover (g_track[0].status_back && !g_track[0].b_okay);
      cover (g_track[1].drop && g_track[1].failed_r[g_track[1].oldest]);
    end
  end

`ifndef DMA_NO_LEMMAS
  // ==========================================================================
  // Lemmas for the induction
  // ==========================================================================

  // The arbiter's order queue holds the bursts of the harness's order list
  // and, unless its data are complete, the burst in the address slice, which
  // alone can have its data ahead of its address. Each ring's own burst
  // queue holds its bursts in the order queue, its response queue adds the
  // bursts that wait for a response or for their address, and the source
  // owes exactly the data beats of its queued bursts. At most one status
  // write of a ring is in flight.
  localparam int TOTAL_W = 6;

  // intake states, as encoded in bk_dma_ring
  localparam logic [1:0] RING_DESC = 2'd1;
  localparam logic [1:0] RING_DATA = 2'd2;
  localparam int BEATS_W = JOB_BEATS_W + 2;

  logic [NUM_RINGS-1:0][TOTAL_W-1:0] queued;
  logic [NUM_RINGS-1:0]              slice_ahead;
  logic                              slice_queued;
  logic [          1:0]              port_span;

  assign port_span    = u_axi.wq_wr_r - u_axi.wq_rd_r;
  assign slice_queued = u_axi.aw_valid_r && (ahead_r == '0);

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      queued[r] = '0;
      for (int k = 0; k < WQ_DEPTH; k++) begin
        if ((3'(unsigned'(k)) < u_axi.wq_cnt_r) &&
            (u_axi.wq_r[u_axi.wq_rd_r+2'(unsigned'(k))].id == AXI_ID_W'(r))) begin
          queued[r] = queued[r] + 1'b1;
        end
      end
      slice_ahead[r] = (ahead_r != '0) && (u_axi.aw_id_r == AXI_ID_W'(r));
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (u_axi.wq_cnt_r <= 3'(WQ_DEPTH));
      assert (port_span == u_axi.wq_cnt_r[1:0]);
      assert (order_cnt_r + 4'(slice_queued) == 4'(u_axi.wq_cnt_r));
      assert ((order_wr_r - order_rd_r) == order_cnt_r[ORDER_PTR_W-1:0]);
      assert (order_cnt_r <= 4'(WQ_DEPTH));
      assert (ahead_r <= 4'd1);
      if (ahead_r != '0) begin
        assert (u_axi.aw_valid_r && (u_axi.wq_cnt_r == '0));
      end
      if (slice_queued) begin
        assert (u_axi.wq_r[u_axi.wq_wr_r-1'b1].id == u_axi.aw_id_r);
      end
      for (int k = 0; k < WQ_DEPTH; k++) begin
        if (4'(unsigned'(k)) < order_cnt_r) begin
          assert (order_r[order_rd_r+3'(unsigned'(k))] ==
                  u_axi.wq_r[u_axi.wq_rd_r+2'(unsigned'(k))].id);
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_lemma
    logic [  BEATS_W-1:0]              data_beats;
    logic                              status_queued;
    logic                              status_answered;
    logic [  TOTAL_W-1:0]              status_out;
    logic [JOB_DEPTH-1:0][TOTAL_W-1:0] data_out;
    logic [          1:0]              wq_span;
    logic [ OQ_PTR_W-1:0]              oq_span;
    logic [          1:0]              job_span;

    assign wq_span  = g_ring[r].u_ring.wq_wr_r - g_ring[r].u_ring.wq_rd_r;
    assign oq_span  = g_ring[r].u_ring.oq_wr_r - g_ring[r].u_ring.oq_rd_r;
    assign job_span = g_ring[r].u_ring.job_wr_r - g_ring[r].u_ring.job_rd_r;

    always_comb begin
      data_beats = '0;
      status_queued = 1'b0;
      for (int k = 0; k < WQ_DEPTH; k++) begin
        if (3'(unsigned'(k)) < g_ring[r].u_ring.wq_cnt_r) begin
          if (g_ring[r].u_ring.wq_r[g_ring[r].u_ring.wq_rd_r+2'(unsigned'(k))].status) begin
            status_queued = 1'b1;
          end else begin
            data_beats = data_beats + BEATS_W'(
                g_ring[r].u_ring.wq_r[g_ring[r].u_ring.wq_rd_r+2'(unsigned'(k))].len) + 1'b1;
          end
        end
      end
      if ((g_ring[r].u_ring.wq_cnt_r != '0) && !g_ring[r].u_ring.wq_head.status) begin
        data_beats = data_beats - BEATS_W'(g_ring[r].u_ring.w_beat_r);
      end

      status_answered = 1'b0;
      status_out = '0;
      data_out = '0;
      for (int k = 0; k < OQ_DEPTH; k++) begin
        if (OQ_CNT_W'(unsigned'(k)) < g_ring[r].u_ring.oq_cnt_r) begin
          if (g_ring[r].u_ring.oq_r[g_ring[r].u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].status) begin
            status_out = status_out + 1'b1;
            if (OQ_CNT_W'(unsigned'(k)) < b_owed_r[r]) begin
              status_answered = 1'b1;
            end
          end else begin
            for (int j = 0; j < JOB_DEPTH; j++) begin
              if (g_ring[r].u_ring.oq_r[g_ring[r].u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].slot == JOB_PTR_W'(unsigned'(j))) begin
                data_out[j] = data_out[j] + 1'b1;
              end
            end
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        // queues against the arbiter and the subordinate
        assert (g_ring[r].u_ring.wq_cnt_r <= 3'(WQ_DEPTH));
        assert (wq_span == g_ring[r].u_ring.wq_cnt_r[1:0]);
        assert (TOTAL_W'(g_ring[r].u_ring.wq_cnt_r) == queued[r]);
        assert (g_ring[r].u_ring.oq_cnt_r <= OQ_CNT_W'(OQ_DEPTH));
        assert (oq_span == g_ring[r].u_ring.oq_cnt_r[OQ_PTR_W-1:0]);
        assert (TOTAL_W'(g_ring[r].u_ring.oq_cnt_r) ==
                TOTAL_W'(g_ring[r].u_ring.wq_cnt_r) + TOTAL_W'(b_owed_r[r]) +
                TOTAL_W'(slice_ahead[r]));
        if (g_ring[r].u_ring.wq_cnt_r == '0) begin
          assert (g_ring[r].u_ring.w_beat_r == '0);
        end else begin
          assert (g_ring[r].u_ring.w_beat_r <= g_ring[r].u_ring.wq_head.len);
        end
        if (g_ring[r].u_ring.aw_wait_r) begin
          if (g_ring[r].u_ring.aw_status_r) begin
            assert (g_ring[r].u_ring.status_ok);
          end else begin
            assert (2'(g_ring[r].u_ring.state_r) == RING_DATA);
            assert (g_ring[r].u_ring.aw_left_r != '0 && g_ring[r].u_ring.room);
          end
        end

        // the source owes the beats of the queued data bursts
        if (2'(g_ring[r].u_ring.state_r) == RING_DATA) begin
          assert (BEATS_W'(g_ring[r].u_ring.src_left_r) ==
                  BEATS_W'(g_ring[r].u_ring.aw_left_r) + data_beats);
        end else begin
          assert (data_beats == '0);
        end
        if (2'(g_ring[r].u_ring.state_r) == RING_DESC) begin
          assert (g_ring[r].u_ring.src_left_r == g_ring[r].u_ring.beats_r);
          assert (g_ring[r].u_ring.job_cnt_r != 3'(JOB_DEPTH));
        end

        // jobs in flight, one status write at most, answered only once sent
        assert (g_ring[r].u_ring.job_cnt_r <= 3'(JOB_DEPTH));
        assert (job_span == g_ring[r].u_ring.job_cnt_r[1:0]);
        assert (status_out == TOTAL_W'((g_ring[r].u_ring.job_cnt_r != '0) &&
                                       g_ring[r].u_ring.job_wb_r[g_ring[r].u_ring.job_rd_r]));
        assert (!(status_queued && status_answered));
        for (int k = 0; k < WQ_DEPTH; k++) begin
          if (3'(unsigned'(k)) < g_ring[r].u_ring.wq_cnt_r) begin
            assert (g_ring[r].u_ring.wq_r[g_ring[r].u_ring.wq_rd_r+2'(unsigned'(k))] ==
                    g_ring[r].u_ring.oq_r[OQ_PTR_W'(g_ring[r].u_ring.oq_rd_r + OQ_PTR_W'(b_owed_r[r]) +
                                             OQ_PTR_W'(unsigned'(k)))]);
          end
        end
        for (int k = 0; k < OQ_DEPTH; k++) begin
          if ((OQ_CNT_W'(unsigned'(k)) < g_ring[r].u_ring.oq_cnt_r) &&
              g_ring[r].u_ring.oq_r[g_ring[r].u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].status) begin
            assert (g_ring[r].u_ring.oq_r[g_ring[r].u_ring.oq_rd_r+OQ_PTR_W'(unsigned'(k))].len == '0);
          end
        end
        if ((g_ring[r].u_ring.job_cnt_r != '0) &&
            g_ring[r].u_ring.job_wb_r[g_ring[r].u_ring.job_rd_r]) begin
          assert (g_ring[r].u_ring.job_pend_r[g_ring[r].u_ring.job_rd_r] == '0);
          assert (g_ring[r].u_ring.job_sent_r[g_ring[r].u_ring.job_rd_r]);
        end
        if (2'(g_ring[r].u_ring.state_r) == RING_DATA) begin
          assert (g_ring[r].u_ring.job_cnt_r != '0);
          assert (g_ring[r].u_ring.data_slot_r == 2'(g_ring[r].u_ring.job_wr_r - 1'b1));
          assert (!g_ring[r].u_ring.job_sent_r[g_ring[r].u_ring.data_slot_r]);
          assert (!g_ring[r].u_ring.job_wb_r[g_ring[r].u_ring.data_slot_r]);
        end
        for (int j = 0; j < JOB_DEPTH; j++) begin
          assert (TOTAL_W'(g_ring[r].u_ring.job_pend_r[j]) == data_out[j]);
          if (3'(2'(2'(unsigned'(j)) - g_ring[r].u_ring.job_rd_r)) >= g_ring[r].u_ring.job_cnt_r) begin
            assert (g_ring[r].u_ring.job_pend_r[j] == '0);
          end
          if ((2'(unsigned'(j)) != g_ring[r].u_ring.job_rd_r) &&
              (3'(2'(2'(unsigned'(j)) - g_ring[r].u_ring.job_rd_r)) < g_ring[r].u_ring.job_cnt_r)) begin
            assert (!g_ring[r].u_ring.job_wb_r[j]);
          end
        end
      end
    end
  end

  // The harness's jobs and writes against the ring's own queues. Beats of a
  // job that were never addressed are drained beats, left only in the newest
  // job of a ring that an error has stopped, and such a job is dropped.
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_track_lemma
    logic                 any_failed;
    logic [JOB_DEPTH-1:0] in_flight;
    logic [ OQ_PTR_W-1:0] slot;

    always_comb begin
      any_failed = 1'b0;
      for (int j = 0; j < JOB_DEPTH; j++) begin
        in_flight[j] = 3'(2'(2'(unsigned'(j)) - g_ring[r].u_ring.job_rd_r)) <
                       g_ring[r].u_ring.job_cnt_r;
        if (in_flight[j] && g_ring[r].u_ring.job_failed_r[j]) begin
          any_failed = 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (g_track[r].job_wr_r == g_ring[r].u_ring.job_wr_r);
        assert (g_track[r].job_rd_r == g_ring[r].u_ring.job_rd_r);
        assert (g_track[r].job_cnt_r == g_ring[r].u_ring.job_cnt_r);
        assert (g_track[r].resp_wr_r == g_ring[r].u_ring.oq_wr_r);
        assert (g_track[r].resp_rd_r == g_ring[r].u_ring.oq_rd_r);
        assert (g_track[r].resp_cnt_r == g_ring[r].u_ring.oq_cnt_r);
        for (int k = 0; k < OQ_DEPTH; k++) begin
          slot = g_ring[r].u_ring.oq_rd_r + OQ_PTR_W'(unsigned'(k));
          if (OQ_CNT_W'(unsigned'(k)) < g_ring[r].u_ring.oq_cnt_r) begin
            assert (g_track[r].resp_status_r[slot] == g_ring[r].u_ring.oq_r[slot].status);
            assert (g_track[r].resp_job_r[slot] == g_ring[r].u_ring.oq_r[slot].slot);
            if (g_ring[r].u_ring.oq_r[slot].status) begin
              assert (g_ring[r].u_ring.oq_r[slot].slot == g_ring[r].u_ring.job_rd_r);
            end
          end
        end

        if (2'(g_ring[r].u_ring.state_r) == RING_DESC) begin
          assert (g_track[r].intake_beats_r == g_ring[r].u_ring.beats_r);
        end
        if (g_ring[r].u_ring.stop_r && (2'(g_ring[r].u_ring.state_r) == RING_DATA)) begin
          assert (g_ring[r].u_ring.drop_rest_r || any_failed);
        end

        for (int j = 0; j < JOB_DEPTH; j++) begin
          if (in_flight[j]) begin
            assert (g_track[r].desc_r[j] == g_ring[r].u_ring.job_desc_r[j]);
            assert (g_track[r].owed_r[j] == g_ring[r].u_ring.job_pend_r[j]);
            assert (g_track[r].failed_r[j] == g_ring[r].u_ring.job_failed_r[j]);
            assert (g_track[r].written_r[j] == g_ring[r].u_ring.job_wb_r[j]);
            if (g_ring[r].u_ring.job_wb_r[j]) begin
              assert (!g_ring[r].u_ring.job_failed_r[j] && !g_ring[r].u_ring.drop_rest_r);
            end
            if ((2'(g_ring[r].u_ring.state_r) == RING_DATA) &&
                (g_ring[r].u_ring.data_slot_r == 2'(unsigned'(j)))) begin
              assert (g_track[r].unaddressed_r[j] >= g_ring[r].u_ring.aw_left_r);
              if (g_track[r].unaddressed_r[j] != g_ring[r].u_ring.aw_left_r) begin
                assert (g_ring[r].u_ring.stop_r);
              end
            end else begin
              assert (g_ring[r].u_ring.job_sent_r[j]);
              if (g_track[r].unaddressed_r[j] != '0) begin
                assert (g_ring[r].u_ring.stop_r && (g_ring[r].u_ring.drop_rest_r || any_failed));
                assert (2'(unsigned'(j)) == g_track[r].newest);
              end
            end
          end
        end
      end
    end
  end
`endif

endmodule

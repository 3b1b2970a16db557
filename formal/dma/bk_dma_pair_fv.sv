// ============================================================================
// bk_dma_pair_fv.sv : both rings and the AXI4 port, free subordinate
// ============================================================================

module bk_dma_pair_fv
  import bk_dma_pkg::*;
  import bk_dma_fv_pkg::*;
#(
    // response queue of the ring engines, 16 in the product
    parameter int OQ_DEPTH = 4
) (
    input  logic                       i_clk,
    input  ring_free_t [NUM_RINGS-1:0] i_ring,
    input  sub_free_t                  i_sub,
    output logic                       o_rst_n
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

  logic rst_n;

  assign o_rst_n = rst_n;

  bk_dma_reset_fv u_reset (
      .i_clk  (i_clk),
      .o_rst_n(rst_n)
  );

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
  assign unused_outputs = ^{
    job_start, ahead, claimed, busy, head_adv, done, drops, err, err_src, err_resp
  };

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    bk_dma_ring #(
        .KIND     (1'(r)),
        .OUT_DEPTH(OQ_DEPTH)
    ) u_ring (
        .i_clk        (i_clk),
        .i_rst_n      (rst_n),
        .i_src_valid  (i_ring[r].src_valid),
        .i_src_data   (i_ring[r].src_data),
        .o_src_ready  (src_ready[r]),
        .i_job_beats  (i_ring[r].job_beats),
        .i_job_info   (i_ring[r].job_info),
        .i_job_waiting(i_ring[r].job_waiting),
        .o_job_start  (job_start[r]),
        .i_run        (i_ring[r].run),
        .i_halted     (i_ring[r].halted),
        .i_owned      (i_ring[r].owned),
        .i_desc_addr  (i_ring[r].desc_addr),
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
      .i_awready (i_sub.awready),
      .o_wdata   (wdata),
      .o_wstrb   (wstrb),
      .o_wlast   (wlast),
      .o_wvalid  (wvalid),
      .i_wready  (i_sub.wready),
      .i_bid     (i_sub.bid),
      .i_bresp   (i_sub.bresp),
      .i_bvalid  (i_sub.bvalid),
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
      .i_arready (i_sub.arready),
      .i_rid     (i_sub.rid),
      .i_rdata   (i_sub.rdata),
      .i_rresp   (i_sub.rresp),
      .i_rlast   (i_sub.rlast),
      .i_rvalid  (i_sub.rvalid),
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

  assign aw_take = awvalid && i_sub.awready;
  assign w_take  = wvalid && i_sub.wready;
  assign w_end   = w_take && wlast;
  assign ar_take = arvalid && i_sub.arready;
  assign b_take  = i_sub.bvalid && bready;
  assign r_take  = i_sub.rvalid && rready;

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
        if ((burst_done && done_id == AXI_ID_W'(r)) != (b_take && i_sub.bid == AXI_ID_W'(r))) begin
          b_owed_r[r] <= (b_take && i_sub.bid == AXI_ID_W'(r)) ? b_owed_r[r] - 1'b1
                                                           : b_owed_r[r] + 1'b1;
        end
        if ((ar_take && arid == AXI_ID_W'(r)) != (r_take && i_sub.rlast && i_sub.rid == AXI_ID_W'(r))) begin
          r_owed_r[r] <= (ar_take && arid == AXI_ID_W'(r)) ? r_owed_r[r] + 1'b1
                                                           : r_owed_r[r] - 1'b1;
        end
        if (r_take && i_sub.rid == AXI_ID_W'(r)) begin
          r_second_r[r] <= !i_sub.rlast;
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
    assume (!i_sub.bvalid || (b_owed_r[i_sub.bid] != '0));
    assume (!i_sub.rvalid || (r_owed_r[i_sub.rid] != '0));
    assume (!i_sub.rvalid || (i_sub.rlast == r_second_r[i_sub.rid]));
    assume (order_cnt_r != ORDER_CNT_W'(ORDER_DEPTH));
    for (int r = 0; r < NUM_RINGS; r++) begin
      assume (!i_ring[r].src_valid || (i_ring[r].job_beats != '0));
    end
  end

  // A source beat stays offered, unchanged, until it is taken.
  logic      [NUM_RINGS-1:0]                  src_hold_r;
  logic      [NUM_RINGS-1:0][ AXI_DATA_W-1:0] src_data_r;
  logic      [NUM_RINGS-1:0][JOB_BEATS_W-1:0] job_beats_r;
  job_info_t [NUM_RINGS-1:0]                  job_info_r;

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (!rst_n) begin
        src_hold_r[r] <= 1'b0;
      end else begin
        src_hold_r[r] <= i_ring[r].src_valid && !src_ready[r];
      end
      src_data_r[r]  <= i_ring[r].src_data;
      job_beats_r[r] <= i_ring[r].job_beats;
      job_info_r[r]  <= i_ring[r].job_info;
    end
  end

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (src_hold_r[r]) begin
        assume (i_ring[r].src_valid);
        assume (i_ring[r].src_data == src_data_r[r]);
        assume (i_ring[r].job_beats == job_beats_r[r]);
        assume (i_ring[r].job_info == job_info_r[r]);
      end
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
`endif

endmodule

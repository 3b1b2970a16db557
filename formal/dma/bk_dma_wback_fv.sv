// ============================================================================
// bk_dma_wback_fv.sv : write-back order proof harness, two rings
// ============================================================================

module bk_dma_wback_fv
  import bk_dma_pkg::*;
  import bk_dma_fv_pkg::*;
#(
    // response queue of the ring engines, 16 in the product
    parameter int OQ_DEPTH = 4
) (
    input logic                       i_clk,
    input ring_free_t [NUM_RINGS-1:0] i_ring,
    input sub_free_t                  i_sub
);

  localparam int OQ_PTR_W = $clog2(OQ_DEPTH);
  localparam int OQ_CNT_W = $clog2(OQ_DEPTH + 1);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic rst_n;

  bk_dma_pair_fv #(
      .OQ_DEPTH(OQ_DEPTH)
  ) u_pair (
      .i_clk  (i_clk),
      .i_ring (i_ring),
      .i_sub  (i_sub),
      .o_rst_n(rst_n)
  );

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
    assign accept           = u_pair.g_ring[r].u_ring.use_ok;
    assign accept_short     = u_pair.g_ring[r].u_ring.use_short;
    assign drop             = u_pair.g_ring[r].u_ring.ret_drop;
    assign status_aw        = u_pair.aw_valid[r] && u_pair.g_ring[r].u_ring.status_aw;
    assign data_aw          = u_pair.aw_valid[r] && !u_pair.g_ring[r].u_ring.status_aw;
    assign aw_take_ring     = u_pair.aw_valid[r] && u_pair.aw_ready[r];
    assign b_okay           = (u_pair.b_resp == RESP_OKAY);
    assign resp_head_status = resp_status_r[resp_rd_r];
    assign resp_head_job    = resp_job_r[resp_rd_r];
    assign status_back      = u_pair.b_valid[r] && resp_head_status;
    assign data_back        = u_pair.b_valid[r] && !resp_head_status;
    assign retire           = status_back || drop;
    assign burst_beats      = (JOB_BEATS_W + 1)'(u_pair.aw_len[r]) + 1'b1;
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
        if (u_pair.b_valid[r]) begin
          resp_rd_r <= resp_rd_r + 1'b1;
        end
        if (aw_take_ring != u_pair.b_valid[r]) begin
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
      if (u_pair.job_start[r]) begin
        intake_beats_r <= i_ring[r].job_beats;
      end
      if (aw_take_ring) begin
        resp_status_r[resp_wr_r] <= status_aw;
        resp_job_r[resp_wr_r]    <= status_aw ? oldest : newest;
      end

      for (int j = 0; j < JOB_DEPTH; j++) begin
        if (accept && (job_wr_r == JOB_PTR_W'(unsigned'(j)))) begin
          desc_r[j]        <= u_pair.g_ring[r].u_ring.next_desc_r;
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
        assert (!status_aw || ((job_cnt_r != '0) && (u_pair.aw_addr[r] == desc_r[oldest] + STATUS_OFS) &&
                               (u_pair.aw_len[r] == '0) && (unaddressed_r[oldest] == '0) &&
                               (owed_r[oldest] == '0) && !failed_r[oldest] && !written_r[oldest]));

        // a data burst stays within the beats of the newest job
        assert (!data_aw || ((job_cnt_r != '0) && !written_r[newest] &&
                             (burst_beats <= {1'b0, unaddressed_r[newest]})));

        // a_status_after_data of bk_dma_ring
        assert (!u_pair.g_ring[r].u_ring.status_aw ||
                (u_pair.g_ring[r].u_ring.job_sent_r[u_pair.g_ring[r].u_ring.ret] &&
                 (u_pair.g_ring[r].u_ring.job_pend_r[u_pair.g_ring[r].u_ring.ret] == '0) &&
                 !u_pair.g_ring[r].u_ring.job_failed_r[u_pair.g_ring[r].u_ring.ret]));
`endif
`ifndef DMA_NO_ORDER
        // A status response retires the oldest job, whose status write it
        // answers, and only an OKAY one advances HEAD.
        assert (!status_back || ((job_cnt_r != '0) && (resp_head_job == oldest) &&
                                 written_r[oldest]));
        assert (u_pair.head_adv[r] == (status_back && b_okay));

        // a job is dropped only once quiet and before any status write
        assert (!drop || ((job_cnt_r != '0) && (owed_r[oldest] == '0) && !written_r[oldest]));

        // a_status_in_order of bk_dma_ring
        assert (!u_pair.g_ring[r].u_ring.b_status ||
                ((u_pair.g_ring[r].u_ring.job_cnt_r != '0) &&
                 u_pair.g_ring[r].u_ring.job_wb_r[u_pair.g_ring[r].u_ring.ret]));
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
      cover (g_track[0].status_aw && (2'(u_pair.g_ring[0].u_ring.state_r) == 2'd2));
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
        in_flight[j] = 3'(2'(2'(unsigned'(j)) - u_pair.g_ring[r].u_ring.job_rd_r)) <
                       u_pair.g_ring[r].u_ring.job_cnt_r;
        if (in_flight[j] && u_pair.g_ring[r].u_ring.job_failed_r[j]) begin
          any_failed = 1'b1;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (g_track[r].job_wr_r == u_pair.g_ring[r].u_ring.job_wr_r);
        assert (g_track[r].job_rd_r == u_pair.g_ring[r].u_ring.job_rd_r);
        assert (g_track[r].job_cnt_r == u_pair.g_ring[r].u_ring.job_cnt_r);
        assert (g_track[r].resp_wr_r == u_pair.g_ring[r].u_ring.oq_wr_r);
        assert (g_track[r].resp_rd_r == u_pair.g_ring[r].u_ring.oq_rd_r);
        assert (g_track[r].resp_cnt_r == u_pair.g_ring[r].u_ring.oq_cnt_r);
        for (int k = 0; k < OQ_DEPTH; k++) begin
          slot = u_pair.g_ring[r].u_ring.oq_rd_r + OQ_PTR_W'(unsigned'(k));
          if (OQ_CNT_W'(unsigned'(k)) < u_pair.g_ring[r].u_ring.oq_cnt_r) begin
            assert (g_track[r].resp_status_r[slot] == u_pair.g_ring[r].u_ring.oq_r[slot].status);
            assert (g_track[r].resp_job_r[slot] == u_pair.g_ring[r].u_ring.oq_r[slot].slot);
            if (u_pair.g_ring[r].u_ring.oq_r[slot].status) begin
              assert (u_pair.g_ring[r].u_ring.oq_r[slot].slot == u_pair.g_ring[r].u_ring.job_rd_r);
            end
          end
        end

        if (2'(u_pair.g_ring[r].u_ring.state_r) == RING_DESC) begin
          assert (g_track[r].intake_beats_r == u_pair.g_ring[r].u_ring.beats_r);
        end
        if (u_pair.g_ring[r].u_ring.stop_r && (2'(u_pair.g_ring[r].u_ring.state_r) == RING_DATA)) begin
          assert (u_pair.g_ring[r].u_ring.drop_rest_r || any_failed);
        end

        for (int j = 0; j < JOB_DEPTH; j++) begin
          if (in_flight[j]) begin
            assert (g_track[r].desc_r[j] == u_pair.g_ring[r].u_ring.job_desc_r[j]);
            assert (g_track[r].owed_r[j] == u_pair.g_ring[r].u_ring.job_pend_r[j]);
            assert (g_track[r].failed_r[j] == u_pair.g_ring[r].u_ring.job_failed_r[j]);
            assert (g_track[r].written_r[j] == u_pair.g_ring[r].u_ring.job_wb_r[j]);
            if (u_pair.g_ring[r].u_ring.job_wb_r[j]) begin
              assert (!u_pair.g_ring[r].u_ring.job_failed_r[j] && !u_pair.g_ring[r].u_ring.drop_rest_r);
            end
            if ((2'(u_pair.g_ring[r].u_ring.state_r) == RING_DATA) &&
                (u_pair.g_ring[r].u_ring.data_slot_r == 2'(unsigned'(j)))) begin
              assert (g_track[r].unaddressed_r[j] >= u_pair.g_ring[r].u_ring.aw_left_r);
              if (g_track[r].unaddressed_r[j] != u_pair.g_ring[r].u_ring.aw_left_r) begin
                assert (u_pair.g_ring[r].u_ring.stop_r);
              end
            end else begin
              assert (u_pair.g_ring[r].u_ring.job_sent_r[j]);
              if (g_track[r].unaddressed_r[j] != '0) begin
                assert (u_pair.g_ring[r].u_ring.stop_r && (u_pair.g_ring[r].u_ring.drop_rest_r || any_failed));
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

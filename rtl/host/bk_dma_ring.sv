// ============================================================================
// bk_dma_ring.sv : pipelined descriptor ring engine
// ============================================================================

module bk_dma_ring
  import bk_dma_pkg::*;
#(
    parameter logic KIND      = 1'b0,
    parameter int   OUT_DEPTH = OUTSTANDING
) (
    input logic i_clk,
    input logic i_rst_n,

    // job source, the first beat carries the job's length and info
    input  logic                        i_src_valid,
    input  logic      [ AXI_DATA_W-1:0] i_src_data,
    output logic                        o_src_ready,
    input  logic      [JOB_BEATS_W-1:0] i_job_beats,
    input  job_info_t                   i_job_info,
    input  logic                        i_job_waiting,
    output logic                        o_job_start,

    // ring control
    input  logic                      i_run,
    input  logic                      i_halted,
    input  logic     [RING_IDX_W-1:0] i_owned,
    input  logic     [AXI_ADDR_W-1:0] i_desc_addr,
    output logic     [ JOB_CNT_W-1:0] o_ahead,
    output logic     [ JOB_CNT_W-1:0] o_claimed,
    output logic                      o_busy,
    output logic                      o_head_adv,
    output logic                      o_done,
    output logic     [           1:0] o_drops,
    output logic                      o_err,
    output err_src_e                  o_err_src,
    output logic     [           1:0] o_err_resp,

    // port arbiter
    output logic                   o_ar_valid,
    output logic [ AXI_ADDR_W-1:0] o_ar_addr,
    input  logic                   i_ar_ready,
    input  logic                   i_r_valid,
    input  logic [ AXI_DATA_W-1:0] i_r_data,
    input  logic [            1:0] i_r_resp,
    input  logic                   i_r_last,
    output logic                   o_aw_valid,
    output logic [ AXI_ADDR_W-1:0] o_aw_addr,
    output logic [BURST_LEN_W-1:0] o_aw_len,
    input  logic                   i_aw_ready,
    output logic                   o_w_valid,
    output logic [ AXI_DATA_W-1:0] o_w_data,
    output logic                   o_w_last,
    input  logic                   i_w_ready,
    input  logic                   i_b_valid,
    input  logic [            1:0] i_b_resp
);

  // job intake: idle, waiting for its descriptor, sending data, draining
  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_DESC  = 2'd1,
    ST_DATA  = 2'd2,
    ST_DRAIN = 2'd3
  } state_e;

  // descriptor read ahead
  typedef enum logic [1:0] {
    ND_EMPTY = 2'd0,
    ND_AR    = 2'd1,
    ND_R     = 2'd2,
    ND_FULL  = 2'd3
  } next_e;

  localparam int BUF_BEATS_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int OQ_PTR_W = $clog2(OUT_DEPTH);
  localparam int OQ_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int PEND_W = OQ_CNT_W;

  typedef struct packed {
    logic                   status;
    logic [JOB_PTR_W-1:0]   slot;
    logic [BURST_LEN_W-1:0] len;
  } burst_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // intake
  state_e                                          state_r;
  logic                                            drop_r;
  logic                                            refused_r;
  logic         [JOB_BEATS_W-1:0]                  beats_r;
  job_info_t                                       info_r;
  logic         [JOB_BEATS_W-1:0]                  src_left_r;
  logic         [JOB_BEATS_W-1:0]                  aw_left_r;
  logic         [BUF_BEATS_W-1:0]                  buf_addr_r;
  logic         [  JOB_PTR_W-1:0]                  data_slot_r;

  // next descriptor
  next_e                                           next_r;
  logic                                            next_stale_r;
  logic                                            next_second_r;
  logic         [ AXI_ADDR_W-1:0]                  next_desc_r;
  logic         [BUF_BEATS_W-1:0]                  next_buf_r;
  logic         [BUF_BEATS_W-1:0]                  next_len_r;
  logic                                            next_used_r;
  logic                                            next_top_r;
  logic                                            next_rerr_r;
  logic         [            1:0]                  next_resp_r;

  // jobs from descriptor use to write-back
  logic         [  JOB_DEPTH-1:0][ AXI_ADDR_W-1:0] job_desc_r;
  job_info_t    [  JOB_DEPTH-1:0]                  job_info_r;
  logic         [  JOB_DEPTH-1:0][JOB_BEATS_W-1:0] job_beats_r;
  logic         [  JOB_DEPTH-1:0]                  job_short_r;
  logic         [  JOB_DEPTH-1:0]                  job_sent_r;
  logic         [  JOB_DEPTH-1:0]                  job_failed_r;
  logic         [  JOB_DEPTH-1:0]                  job_wb_r;
  logic         [  JOB_DEPTH-1:0][     PEND_W-1:0] job_pend_r;
  logic         [  JOB_PTR_W-1:0]                  job_wr_r;
  logic         [  JOB_PTR_W-1:0]                  job_rd_r;
  logic         [  JOB_CNT_W-1:0]                  job_cnt_r;
  logic                                            stop_r;
  logic                                            drop_rest_r;

  // bursts awaiting data, writes awaiting responses
  burst_t       [   WQ_DEPTH-1:0]                  wq_r;
  logic         [   WQ_PTR_W-1:0]                  wq_wr_r;
  logic         [   WQ_PTR_W-1:0]                  wq_rd_r;
  logic         [   WQ_CNT_W-1:0]                  wq_cnt_r;
  logic         [BURST_LEN_W-1:0]                  w_beat_r;
  burst_t       [  OUT_DEPTH-1:0]                  oq_r;
  logic         [   OQ_PTR_W-1:0]                  oq_wr_r;
  logic         [   OQ_PTR_W-1:0]                  oq_rd_r;
  logic         [   OQ_CNT_W-1:0]                  oq_cnt_r;
  logic                                            aw_wait_r;
  logic                                            aw_status_r;

  logic                                            start;
  logic                                            take;
  logic                                            next_go;
  logic                                            flush;
  logic                                            next_ready;
  logic                                            use_desc;
  logic                                            use_ok;
  logic                                            use_short;
  logic                                            desc_fail;
  logic                                            desc_owned;
  logic                                            r_hs;
  logic                                            r_bad;
  logic         [  BUF_BEATS_W:0]                  r_end;
  logic         [       PAGE_W:0]                  page_left;
  logic         [JOB_BEATS_W-1:0]                  burst_beats;
  logic                                            room;
  logic                                            data_ok;
  logic                                            status_ok;
  logic                                            data_aw;
  logic                                            status_aw;
  logic                                            aw_hs;
  logic                                            w_hs;
  logic                                            w_last;
  burst_t                                          wq_head;
  burst_t                                          aw_burst;
  burst_t                                          oq_head;
  logic                                            b_bad;
  logic                                            b_status;
  logic                                            b_data;
  logic         [  JOB_PTR_W-1:0]                  ret;
  logic                                            ret_ready;
  logic                                            ret_drop;
  logic                                            ret_wb;
  logic                                            drain;
  logic                                            src_pop;
  logic                                            intake_end;
  logic                                            clean;
  logic                                            err_data;
  logic                                            err_wback;
  logic                                            err_desc;
  desc_status_t                                    status;

  // ==========================================================================
  // Job intake
  // ==========================================================================

  // A job whose descriptor cannot be claimed is drained and dropped whole.
  assign start = (state_r == ST_IDLE) && i_src_valid && (job_cnt_r != JOB_CNT_W'(JOB_DEPTH));
  assign take = i_run && !i_halted && !stop_r && (i_owned > RING_IDX_W'(job_cnt_r));
  assign o_job_start = start;

  // checks in order: read response, done flag, top of memory, length
  assign next_ready = (next_r == ND_FULL) && !next_stale_r;
  assign desc_owned = (i_owned > RING_IDX_W'(job_cnt_r));
  assign use_desc = (state_r == ST_DESC) && next_ready && !stop_r && desc_owned;
  assign desc_fail = next_rerr_r || next_used_r || next_top_r;
  assign use_short = (BUF_BEATS_W'(beats_r) > next_len_r);
  assign use_ok = use_desc && !desc_fail;
  assign err_desc = use_desc && desc_fail;

  // ==========================================================================
  // Descriptor read ahead
  // ==========================================================================

  // The descriptor at HEAD plus the jobs in flight is read for a job that
  // waits behind the current one, or for the job just started, whose read
  // RUN does not gate. A copy that may have gone stale is dropped, and a
  // read of it that is still on the bus is discarded when it returns.
  assign next_go = (next_r == ND_EMPTY) && !stop_r && !i_halted && !o_err && desc_owned &&
                   (job_cnt_r != JOB_CNT_W'(JOB_DEPTH)) &&
                   ((i_run && i_job_waiting) || (state_r == ST_DESC));
  assign flush   = (next_r != ND_EMPTY) &&
                   (stop_r || i_halted || !desc_owned || ((state_r != ST_DESC) && !i_run));

  assign r_hs = i_r_valid;
  assign r_bad = i_r_resp != RESP_OKAY;
  assign r_end = {1'b0, next_buf_r} + {1'b0, i_r_data[AXI_ADDR_W-1:BEAT_SHIFT]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r        <= ND_EMPTY;
      next_stale_r  <= 1'b0;
      next_second_r <= 1'b0;
    end else begin
      case (next_r)
        ND_EMPTY: begin
          if (next_go) begin
            next_r        <= ND_AR;
            next_stale_r  <= 1'b0;
            next_second_r <= 1'b0;
          end
        end
        ND_AR: begin
          next_stale_r <= next_stale_r || flush;
          if (i_ar_ready) begin
            next_r <= ND_R;
          end
        end
        ND_R: begin
          next_stale_r <= next_stale_r || flush;
          if (r_hs) begin
            next_second_r <= 1'b1;
          end
          if (r_hs && i_r_last) begin
            next_r <= (next_stale_r || flush) ? ND_EMPTY : ND_FULL;
          end
        end
        default: begin
          if (use_desc || flush) begin
            next_r <= ND_EMPTY;
          end
        end
      endcase
    end
  end

  // a buffer ending above 2^32 is refused, one ending exactly there is legal
  always_ff @(posedge i_clk) begin
    if (next_go) begin
      next_desc_r <= i_desc_addr;
    end
    if ((next_r == ND_R) && r_hs) begin
      if (!next_second_r) begin
        next_buf_r  <= i_r_data[AXI_ADDR_W-1:BEAT_SHIFT];
        next_rerr_r <= r_bad;
        next_resp_r <= i_r_resp;
      end else begin
        next_len_r  <= i_r_data[AXI_ADDR_W-1:BEAT_SHIFT];
        next_used_r <= i_r_data[DONE_BIT];
        next_top_r  <= r_end[BUF_BEATS_W] && (r_end[BUF_BEATS_W-1:0] != '0);
        if (!next_rerr_r) begin
          next_rerr_r <= r_bad;
          next_resp_r <= i_r_resp;
        end
      end
    end
  end

  assign o_ar_valid = (next_r == ND_AR);
  assign o_ar_addr  = next_desc_r;

  // ==========================================================================
  // Burst split
  // ==========================================================================

  // A burst ends at 16 beats, at the job's end or at the next 4 KB boundary.
  assign page_left  = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(buf_addr_r[PAGE_W-1:0]);

  always_comb begin
    burst_beats = JOB_BEATS_W'(BURST_MAX);
    if (aw_left_r < burst_beats) begin
      burst_beats = aw_left_r;
    end
    if (JOB_BEATS_W'(page_left) < burst_beats) begin
      burst_beats = JOB_BEATS_W'(page_left);
    end
  end

  // ==========================================================================
  // Write addresses
  // ==========================================================================

  // The oldest job writes its status once its data have all been answered,
  // ahead of further data bursts. An address once presented is held until
  // taken, even after an error has stopped the ring.
  assign ret = job_rd_r;
  assign ret_ready = (job_cnt_r != '0) && job_sent_r[ret] && (job_pend_r[ret] == '0) &&
                     !job_wb_r[ret];
  assign ret_wb = ret_ready && !job_failed_r[ret] && !drop_rest_r;
  assign ret_drop = ret_ready && (job_failed_r[ret] || drop_rest_r);

  assign room = (oq_cnt_r != OQ_CNT_W'(OUT_DEPTH)) && (wq_cnt_r != WQ_CNT_W'(WQ_DEPTH));
  assign status_ok = ret_wb && room;
  assign data_ok = (state_r == ST_DATA) && (aw_left_r != '0) && !stop_r && room;

  always_comb begin
    if (aw_wait_r) begin
      status_aw = aw_status_r;
      data_aw   = !aw_status_r;
    end else begin
      status_aw = status_ok;
      data_aw   = !status_ok && data_ok;
    end
  end

  assign o_aw_valid = status_aw || data_aw;
  assign o_aw_addr  = status_aw ? job_desc_r[ret] + STATUS_OFS : {buf_addr_r, BEAT_SHIFT'(0)};
  assign o_aw_len   = status_aw ? '0 : BURST_LEN_W'(burst_beats - 1'b1);
  assign aw_hs      = o_aw_valid && i_aw_ready;

  always_comb begin
    aw_burst        = '0;
    aw_burst.status = status_aw;
    aw_burst.slot   = status_aw ? ret : data_slot_r;
    aw_burst.len    = o_aw_len;
  end

  // ==========================================================================
  // Write data
  // ==========================================================================

  // Bursts leave in address order, data beats from the source and the
  // status beat of the oldest job, which has one write-back at most.
  assign wq_head = wq_r[wq_rd_r];

  always_comb begin
    status           = '0;
    status.done      = 1'b1;
    status.short_buf = job_short_r[ret];
    status.kind      = KIND;
    status.ch        = job_info_r[ret].ch;
    status.col       = job_info_r[ret].col;
    status.seq       = job_info_r[ret].seq;
    status.beats     = job_beats_r[ret];
  end

  assign o_w_valid = (wq_cnt_r != '0) && (wq_head.status || i_src_valid);
  assign o_w_data = wq_head.status ? status : i_src_data;
  assign w_hs = o_w_valid && i_w_ready;
  assign w_last = (w_beat_r == wq_head.len);
  assign o_w_last = w_last;

  // Beats behind the addressed bursts are drained once the ring has stopped.
  assign drain       = ((state_r == ST_DRAIN) && (src_left_r != '0)) ||
                       ((state_r == ST_DATA) && stop_r && !data_aw && (src_left_r != '0) &&
                        (src_left_r == aw_left_r));
  assign o_src_ready = drain || ((wq_cnt_r != '0) && !wq_head.status && i_w_ready);
  assign src_pop = o_src_ready && i_src_valid;
  assign intake_end = ((state_r == ST_DATA) || (state_r == ST_DRAIN)) && (src_left_r == '0);
  assign clean = (job_cnt_r == '0) && ((state_r == ST_IDLE) || intake_end);

  // ==========================================================================
  // Responses
  // ==========================================================================

  assign oq_head = oq_r[oq_rd_r];
  assign b_bad = i_b_valid && (i_b_resp != RESP_OKAY);
  assign b_status = i_b_valid && oq_head.status;
  assign b_data = i_b_valid && !oq_head.status;
  assign err_data = b_data && b_bad;
  assign err_wback = b_status && b_bad;

  // ==========================================================================
  // Intake state
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      drop_r     <= 1'b0;
      refused_r  <= 1'b0;
      src_left_r <= '0;
      aw_left_r  <= '0;
    end else begin
      if (start) begin
        src_left_r <= i_job_beats;
      end else if (src_pop) begin
        src_left_r <= src_left_r - 1'b1;
      end

      // a drained beat is also dropped from the beats still to address
      if (use_ok && !use_short) begin
        aw_left_r <= beats_r;
      end else if (aw_hs && data_aw) begin
        aw_left_r <= aw_left_r - burst_beats;
      end else if ((state_r == ST_DATA) && drain && i_src_valid) begin
        aw_left_r <= aw_left_r - 1'b1;
      end

      case (state_r)
        ST_IDLE: begin
          if (start) begin
            drop_r    <= !take;
            refused_r <= !take;
            state_r   <= take ? ST_DESC : ST_DRAIN;
          end
        end

        // TAIL moved back over the descriptor in the cycle the job started
        ST_DESC: begin
          if (stop_r || !desc_owned) begin
            drop_r  <= 1'b1;
            state_r <= ST_DRAIN;
          end else if (use_desc) begin
            drop_r  <= desc_fail;
            state_r <= (desc_fail || use_short) ? ST_DRAIN : ST_DATA;
          end
        end

        ST_DATA: begin
          if (intake_end) begin
            state_r <= ST_IDLE;
          end
        end

        ST_DRAIN: begin
          if (intake_end) begin
            state_r <= ST_IDLE;
          end
        end

        default: state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      beats_r <= i_job_beats;
      info_r  <= i_job_info;
    end
    if (use_ok) begin
      buf_addr_r  <= next_buf_r;
      data_slot_r <= job_wr_r;
    end else if (aw_hs && data_aw) begin
      buf_addr_r <= buf_addr_r + BUF_BEATS_W'(burst_beats);
    end
  end

  // ==========================================================================
  // Jobs in flight
  // ==========================================================================

  // A job is retired in order, by its write-back response or, after an
  // error of its own or of an older job, as a drop once it is quiet.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_wr_r     <= '0;
      job_rd_r     <= '0;
      job_cnt_r    <= '0;
      job_sent_r   <= '0;
      job_failed_r <= '0;
      job_wb_r     <= '0;
      job_pend_r   <= '0;
      stop_r       <= 1'b0;
      drop_rest_r  <= 1'b0;
    end else begin
      if (use_ok) begin
        job_wr_r               <= job_wr_r + 1'b1;
        job_sent_r[job_wr_r]   <= use_short;
        job_failed_r[job_wr_r] <= 1'b0;
        job_wb_r[job_wr_r]     <= 1'b0;
      end
      if ((state_r == ST_DATA) && intake_end) begin
        job_sent_r[data_slot_r] <= 1'b1;
      end

      for (int j = 0; j < JOB_DEPTH; j++) begin
        if ((aw_hs && data_aw && (data_slot_r == JOB_PTR_W'(j))) !=
            (b_data && (oq_head.slot == JOB_PTR_W'(j)))) begin
          job_pend_r[j] <= (aw_hs && data_aw) && (data_slot_r == JOB_PTR_W'(j)) ?
                           job_pend_r[j] + 1'b1 : job_pend_r[j] - 1'b1;
        end
      end

      if (err_data) begin
        job_failed_r[oq_head.slot] <= 1'b1;
      end
      if (aw_hs && status_aw) begin
        job_wb_r[ret] <= 1'b1;
      end

      if (b_status || ret_drop) begin
        job_rd_r <= job_rd_r + 1'b1;
      end
      if (use_ok != (b_status || ret_drop)) begin
        job_cnt_r <= use_ok ? job_cnt_r + 1'b1 : job_cnt_r - 1'b1;
      end

      // Errors stop new bursts at once. Jobs behind a failed one are
      // dropped, and the ring is clean again once nothing is in flight. The
      // flags clear as a drain ends too, so that a job starting in the first
      // idle cycle after a drain is taken once the ring has been restarted.
      if (err_data || err_wback || err_desc) begin
        stop_r <= 1'b1;
      end else if (clean) begin
        stop_r <= 1'b0;
      end
      if (err_wback || (ret_drop && job_failed_r[ret])) begin
        drop_rest_r <= 1'b1;
      end else if (clean) begin
        drop_rest_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (use_ok) begin
      job_desc_r[job_wr_r]  <= next_desc_r;
      job_info_r[job_wr_r]  <= info_r;
      job_beats_r[job_wr_r] <= beats_r;
      job_short_r[job_wr_r] <= use_short;
    end
  end

  // ==========================================================================
  // Burst queues
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r   <= 1'b0;
      aw_status_r <= 1'b0;
      wq_wr_r     <= '0;
      wq_rd_r     <= '0;
      wq_cnt_r    <= '0;
      w_beat_r    <= '0;
      oq_wr_r     <= '0;
      oq_rd_r     <= '0;
      oq_cnt_r    <= '0;
    end else begin
      aw_wait_r   <= o_aw_valid && !i_aw_ready;
      aw_status_r <= status_aw;

      if (aw_hs) begin
        wq_wr_r <= wq_wr_r + 1'b1;
        oq_wr_r <= oq_wr_r + 1'b1;
      end
      if (w_hs && w_last) begin
        wq_rd_r <= wq_rd_r + 1'b1;
      end
      if (aw_hs != (w_hs && w_last)) begin
        wq_cnt_r <= aw_hs ? wq_cnt_r + 1'b1 : wq_cnt_r - 1'b1;
      end
      if (w_hs) begin
        w_beat_r <= w_last ? '0 : w_beat_r + 1'b1;
      end

      if (i_b_valid) begin
        oq_rd_r <= oq_rd_r + 1'b1;
      end
      if (aw_hs != i_b_valid) begin
        oq_cnt_r <= aw_hs ? oq_cnt_r + 1'b1 : oq_cnt_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_hs) begin
      wq_r[wq_wr_r] <= aw_burst;
      oq_r[oq_wr_r] <= aw_burst;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================

  assign o_ahead = job_cnt_r;
  assign o_claimed = job_cnt_r + JOB_CNT_W'(state_r == ST_DESC);
  // A job refused at its first beat holds no descriptor and makes no bus
  // transfer, so its drain leaves the ring idle for BASE, SIZE and RESTART.
  assign o_busy     = (state_r == ST_DESC) || (state_r == ST_DATA) ||
                      ((state_r == ST_DRAIN) && !refused_r) || (job_cnt_r != '0) ||
                      (next_r == ND_AR) || (next_r == ND_R) || i_job_waiting;
  assign o_head_adv = b_status && !b_bad;
  assign o_done = o_head_adv;
  assign o_drops    = 2'(intake_end && drop_r) +
                      2'((b_status && (b_bad || job_short_r[ret])) || ret_drop);

  // a response error belongs to an older job than a descriptor error
  always_comb begin
    o_err      = 1'b0;
    o_err_src  = ERR_NONE;
    o_err_resp = RESP_OKAY;
    if (err_data) begin
      o_err      = 1'b1;
      o_err_src  = ERR_DATA;
      o_err_resp = i_b_resp;
    end else if (err_wback) begin
      o_err      = 1'b1;
      o_err_src  = ERR_WBACK;
      o_err_resp = i_b_resp;
    end else if (err_desc && next_rerr_r) begin
      o_err      = 1'b1;
      o_err_src  = ERR_DESC;
      o_err_resp = next_resp_r;
    end else if (err_desc && next_used_r) begin
      o_err      = 1'b1;
      o_err_src  = ERR_USED;
      o_err_resp = RESP_OKAY;
    end else if (err_desc) begin
      o_err      = 1'b1;
      o_err_src  = ERR_TOP;
      o_err_resp = RESP_OKAY;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // only the low address word and the done flag of a descriptor are used
  logic unused_bits;
  assign unused_bits = ^{i_r_data[DONE_BIT-1:AXI_ADDR_W], i_r_data[BEAT_SHIFT-1:0], wq_head.slot,
                         oq_head.len};

  // verilog_format: off
`ifndef SYNTHESIS
  // responses arrive only for requests of this ring
  a_r_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> next_r == ND_R);

  a_b_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> oq_cnt_r != '0);

  a_two_desc_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_r_valid && i_r_last |-> next_second_r);

  // bursts within 16 beats and one 4 KB page
  a_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_aw |-> burst_beats != '0 && burst_beats <= JOB_BEATS_W'(BURST_MAX));

  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_aw |-> {1'b0, o_aw_addr[11:0]} + 13'({o_aw_len, 3'b111}) < 13'h1000);

  a_queues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    oq_cnt_r <= OQ_CNT_W'(OUT_DEPTH) && wq_cnt_r <= WQ_CNT_W'(WQ_DEPTH) &&
    job_cnt_r <= JOB_CNT_W'(JOB_DEPTH));

  a_data_job_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DATA |-> job_cnt_r != '0 && data_slot_r == job_wr_r - 1'b1);

  // A descriptor is read only while the ring owns it. A read for a started
  // job was checked when it was issued. Also proved in formal/dma.
  a_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && i_ar_ready && !next_stale_r && state_r != ST_DESC |->
      i_owned > RING_IDX_W'(job_cnt_r));

  // A started job either has its descriptor read on the way or issues it at
  // once, whatever RUN does, or it is drained.
  a_desc_read_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DESC && next_r == ND_EMPTY && !stop_r && !o_err && desc_owned |-> next_go);

  a_desc_used_at_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_DESC && next_r == ND_FULL && !stop_r && desc_owned |-> use_desc);

  // a ring refusing jobs never turns busy
  a_busy_only_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_busy ##1 o_busy |-> $past(i_run && !i_halted));

  // requests held until taken
  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(o_ar_addr));

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid && !i_aw_ready |=> o_aw_valid && $stable(o_aw_addr) && $stable(o_aw_len));

  // the source is never read past its job
  a_src_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) src_pop |-> src_left_r != '0);

  a_job_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_job_beats != '0);

  // a status word only after every data response of its job, in job order
  a_status_after_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_aw |-> job_sent_r[ret] && job_pend_r[ret] == '0 && !job_failed_r[ret]);

  a_status_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    b_status |-> job_cnt_r != '0 && job_wb_r[ret]);

  // Copy of each descriptor as read, kept apart from the job registers. Data
  // go only into the buffer of the job that sends them, and a status word
  // only into a descriptor read with OKAY, its done flag clear and its
  // buffer below the top of memory. Also proved in formal/dma.
  logic                                   read_ok_r;
  logic [BUF_BEATS_W-1:0]                 read_buf_r;
  logic [              BUF_BEATS_W:0]     read_end;
  logic [  JOB_DEPTH-1:0]                 copy_ok_r;
  logic [  JOB_DEPTH-1:0][BUF_BEATS_W:0]  copy_end_r;
  logic [  JOB_DEPTH-1:0][BUF_BEATS_W-1:0] copy_buf_r;
  logic [              BUF_BEATS_W:0]     burst_end;

  assign read_end = {1'b0, read_buf_r} + {1'b0, i_r_data[AXI_ADDR_W-1:BEAT_SHIFT]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (next_r == ND_EMPTY)) begin
      read_ok_r <= 1'b0;
    end else if ((next_r == ND_R) && i_r_valid) begin
      if (!next_second_r) begin
        read_ok_r  <= !r_bad;
        read_buf_r <= i_r_data[AXI_ADDR_W-1:BEAT_SHIFT];
      end else begin
        read_ok_r <= read_ok_r && !r_bad && !i_r_data[DONE_BIT] &&
                     (read_end <= (BUF_BEATS_W + 1)'(1 << BUF_BEATS_W));
      end
    end
    if (use_desc) begin
      copy_ok_r[job_wr_r]  <= read_ok_r;
      copy_buf_r[job_wr_r] <= read_buf_r;
      copy_end_r[job_wr_r] <= {1'b0, read_buf_r} + {1'b0, next_len_r};
    end
  end

  assign burst_end = {1'b0, buf_addr_r} + (BUF_BEATS_W + 1)'(burst_beats);

  a_data_in_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    data_aw |-> copy_ok_r[data_slot_r] && buf_addr_r >= copy_buf_r[data_slot_r] &&
      burst_end <= copy_end_r[data_slot_r]);

  a_status_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    status_aw |-> copy_ok_r[ret] && o_aw_addr == job_desc_r[ret] + STATUS_OFS);
`endif
// verilog_format: on

endmodule

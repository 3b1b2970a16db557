// ============================================================================
// bk_export.sv : histogram export buffer on the bank-read tap
// ============================================================================

module bk_export
  import bk_pkg::*;
  import bk_dma_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // bank-read tap, no backpressure
    input logic     i_tap_valid,
    input rd_beat_t i_tap_beat,

    // admission
    input  logic [    NUM_CH-1:0] i_mask,
    input  logic                  i_run,
    input  logic                  i_halted,
    input  logic [RING_IDX_W-1:0] i_owned,
    output logic                  o_refused,

    // export ring source
    output logic                       o_src_valid,
    output logic      [AXI_DATA_W-1:0] o_src_data,
    input  logic                       i_src_ready,
    output job_info_t                  o_job_info,
    output logic                       o_job_waiting,
    input  logic                       i_job_start,
    input  logic      [ JOB_CNT_W-1:0] i_claimed
);

  localparam int LEVEL_W = EXP_BUF_AW + 1;
  localparam int RA_DEPTH = 4;
  localparam int RA_PTR_W = 2;
  localparam int RA_CNT_W = 3;
  localparam int RA_LIMIT = 3;
  localparam int INFO_DEPTH = 4;
  localparam int INFO_PTR_W = 2;

  localparam logic [LEVEL_W-1:0] JOB_WORDS = LEVEL_W'(EXP_BEATS);
  localparam logic [LEVEL_W-1:0] ROOM_LIMIT = LEVEL_W'(EXP_BUF_DEPTH - EXP_BEATS);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // registered tap
  logic                                       tap_valid_r;
  job_kind_e                                  tap_kind_r;
  logic                                       tap_drop_r;
  logic      [      CH_W-1:0]                 tap_ch_r;
  logic      [     COL_W-1:0]                 tap_col_r;
  logic      [          15:0]                 tap_seq_r;
  seg_e                                       tap_seg_r;
  logic      [    PAIR_W-1:0]                 tap_pair_r;
  count_t    [           1:0]                 tap_hist_r;
  count_t    [           1:0]                 tap_trunc_r;
  logic                                       tap_last_r;

  // admission and buffer levels
  logic                                       active_r;
  logic      [   LEVEL_W-1:0]                 reserved_r;
  logic      [   LEVEL_W-1:0]                 avail_r;
  logic      [EXP_BUF_AW-1:0]                 wr_ptr_r;
  logic      [EXP_BUF_AW-1:0]                 rd_ptr_r;
  job_info_t [INFO_DEPTH-1:0]                 info_r;
  logic      [INFO_PTR_W-1:0]                 info_wr_r;
  logic      [INFO_PTR_W-1:0]                 info_rd_r;
  logic      [ JOB_CNT_W-1:0]                 jobs_r;
  logic      [RING_IDX_W-1:0]                 claims;

  // read-ahead FIFO
  logic      [  RA_DEPTH-1:0][AXI_DATA_W-1:0] ra_data_r;
  logic      [  RA_PTR_W-1:0]                 ra_wr_r;
  logic      [  RA_PTR_W-1:0]                 ra_rd_r;
  logic      [  RA_CNT_W-1:0]                 ra_cnt_r;
  logic                                       inflight_r;

  logic      [    NUM_CH-1:0]                 mask_bits;
  logic      [NUM_CH_MAX-1:0]                 mask_word;
  logic                                       first;
  logic                                       selected;
  logic                                       room;
  logic                                       desc_ok;
  logic                                       take;
  logic                                       wr_en;
  exp_beat_t                                  wr_beat;
  logic                                       rd_issue;
  logic      [AXI_DATA_W-1:0]                 ram_rdata;
  logic      [AXI_DATA_W-1:0]                 ram_a_rdata;
  logic                                       ra_pop;

  // ==========================================================================
  // Tap register
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_valid_r <= 1'b0;
    end else begin
      tap_valid_r <= i_tap_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tap_valid) begin
      tap_kind_r  <= i_tap_beat.job.kind;
      tap_drop_r  <= i_tap_beat.job.drop;
      tap_ch_r    <= i_tap_beat.job.ch;
      tap_col_r   <= i_tap_beat.job.col_addr;
      tap_seq_r   <= i_tap_beat.job.col_seq;
      tap_seg_r   <= i_tap_beat.seg;
      tap_pair_r  <= i_tap_beat.pair;
      tap_hist_r  <= i_tap_beat.hist;
      tap_trunc_r <= i_tap_beat.trunc;
      tap_last_r  <= i_tap_beat.last;
    end
  end

  // ==========================================================================
  // Admission
  // ==========================================================================

  assign mask_bits = i_mask;

  always_comb begin
    mask_word = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      mask_word[c] = mask_bits[c];
    end
  end

  // A job is taken whole at its first beat, with its buffer space reserved
  // and a descriptor that neither a waiting job nor the ring has claimed.
  assign first     = tap_valid_r && (tap_kind_r == JOB_COARSE) && !tap_drop_r &&
                     (tap_seg_r == SEG_SPAN_ENTRY) && (tap_pair_r == '0);
  assign selected = mask_word[tap_ch_r];
  assign room = (reserved_r <= ROOM_LIMIT);
  assign claims = RING_IDX_W'(jobs_r) + RING_IDX_W'(i_claimed);
  assign desc_ok = (i_owned > claims);
  assign take = first && selected && i_run && !i_halted && room && desc_ok;
  assign o_refused = first && selected && !take;

  assign wr_en = tap_valid_r && (take || active_r);

  always_comb begin
    wr_beat            = '0;
    wr_beat.ch         = tap_ch_r;
    wr_beat.seg        = tap_seg_r;
    wr_beat.pair       = tap_pair_r;
    wr_beat.trunc_odd  = tap_trunc_r[1];
    wr_beat.trunc_even = tap_trunc_r[0];
    wr_beat.hist_odd   = tap_hist_r[1];
    wr_beat.hist_even  = tap_hist_r[0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r   <= 1'b0;
      reserved_r <= '0;
      avail_r    <= '0;
      wr_ptr_r   <= '0;
      rd_ptr_r   <= '0;
      info_wr_r  <= '0;
      info_rd_r  <= '0;
      jobs_r     <= '0;
    end else begin
      if (wr_en && tap_last_r) begin
        active_r <= 1'b0;
      end else if (take) begin
        active_r <= 1'b1;
      end

      // reserve a whole job, release word by word as it is read
      if (take) begin
        reserved_r <= reserved_r + JOB_WORDS - LEVEL_W'(rd_issue);
      end else if (rd_issue) begin
        reserved_r <= reserved_r - 1'b1;
      end

      if (wr_en != rd_issue) begin
        avail_r <= wr_en ? avail_r + 1'b1 : avail_r - 1'b1;
      end
      if (wr_en) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (rd_issue) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end

      // jobs not yet started by the ring
      if (take) begin
        info_wr_r <= info_wr_r + 1'b1;
      end
      if (i_job_start) begin
        info_rd_r <= info_rd_r + 1'b1;
      end
      if (take != i_job_start) begin
        jobs_r <= take ? jobs_r + 1'b1 : jobs_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      info_r[info_wr_r] <= '{ch: tap_ch_r, col: tap_col_r, seq: tap_seq_r};
    end
  end

  assign o_job_info    = info_r[info_rd_r];
  assign o_job_waiting = (jobs_r != '0);

  // ==========================================================================
  // Export buffer
  // ==========================================================================

  bk_ram_2p #(
      .DEPTH(EXP_BUF_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buf (
      .i_clk    (i_clk),
      .i_a_en   (wr_en),
      .i_a_we   (1'b1),
      .i_a_addr (wr_ptr_r),
      .i_a_wdata(wr_beat),
      .o_a_rdata(ram_a_rdata),
      .i_b_en   (rd_issue),
      .i_b_we   (1'b0),
      .i_b_addr (rd_ptr_r),
      .i_b_wdata('0),
      .o_b_rdata(ram_rdata)
  );

  // ==========================================================================
  // Read-ahead FIFO
  // ==========================================================================

  // Reads are issued while the FIFO and the read in flight leave a free
  // entry, which sustains one beat per cycle behind the one-cycle RAM read.
  assign rd_issue = (avail_r != '0) && ((ra_cnt_r + RA_CNT_W'(inflight_r)) < RA_CNT_W'(RA_LIMIT));

  assign o_src_valid = (ra_cnt_r != '0);
  assign o_src_data = ra_data_r[ra_rd_r];
  assign ra_pop = o_src_valid && i_src_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= 1'b0;
      ra_wr_r    <= '0;
      ra_rd_r    <= '0;
      ra_cnt_r   <= '0;
    end else begin
      inflight_r <= rd_issue;
      if (inflight_r) begin
        ra_wr_r <= ra_wr_r + 1'b1;
      end
      if (ra_pop) begin
        ra_rd_r <= ra_rd_r + 1'b1;
      end
      if (inflight_r != ra_pop) begin
        ra_cnt_r <= inflight_r ? ra_cnt_r + 1'b1 : ra_cnt_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (inflight_r) begin
      ra_data_r[ra_wr_r] <= ram_rdata;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // tap fields the export does not use
  logic unused_tap;
  assign unused_tap = ^{i_tap_beat.job.ctx, i_tap_beat.job.no_ref, i_tap_beat.job.overrun,
                        i_tap_beat.job.col_first, i_tap_beat.job.col_last, ram_a_rdata};

  // verilog_format: off
`ifndef SYNTHESIS
  a_reserve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reserved_r <= LEVEL_W'(EXP_BUF_DEPTH));

  a_avail_within_reserve :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) avail_r <= reserved_r);

  a_jobs_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) jobs_r <= JOB_CNT_W'(EXP_JOBS_MAX));

  a_no_start_without_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_start |-> jobs_r != '0);

  // a taken job's beats are contiguous coarse beats
  a_active_coarse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tap_valid_r && active_r |-> tap_kind_r == JOB_COARSE && !first);

  a_ra_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ra_cnt_r <= RA_CNT_W'(RA_LIMIT));
`endif
// verilog_format: on

endmodule

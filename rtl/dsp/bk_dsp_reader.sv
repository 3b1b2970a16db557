// ============================================================================
// bk_dsp_reader.sv : bank reader for one period
// ============================================================================

module bk_dsp_reader
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input dsp_ctx_t [NUM_CTX-1:0] i_ctx,
    input logic                   i_abort,

    // period to read
    input  logic      i_start,
    input  col_info_t i_col,
    output logic      o_busy,
    output logic      o_last_read,
    output logic      o_pending,

    // engine read ports
    output logic   [ NUM_ENG-1:0]      o_rd_valid,
    output logic                       o_rd_bank,
    output logic   [ENG_CH_W-1:0]      o_rd_ch,
    output logic   [  PAIR_W-1:0]      o_rd_pair,
    input  logic   [ NUM_ENG-1:0]      i_rd_valid,
    input  count_t [ NUM_ENG-1:0][1:0] i_rd_hist,
    input  count_t [ NUM_ENG-1:0][1:0] i_rd_trunc,

    // reference read port
    output logic                    o_ref_rd_valid,
    output logic                    o_ref_rd_bank,
    output logic   [REF_PAIR_W-1:0] o_ref_rd_pair,
    input  logic                    i_ref_rd_valid,
    input  count_t [           1:0] i_ref_rd_hist,

    // reference window
    output logic      [1:0][REF_ZS_W-1:0] o_ref_zs,
    output logic                          o_t0_valid,
    output t0_stats_t                     o_t0,

    // bin stream
    output logic     o_valid,
    input  logic     i_ready,
    output rd_beat_t o_beat
);

  localparam int CH_PER_ENG = NUM_CH / 2;
  localparam int SKID_DEPTH = HIST_RD_LAT + 2;
  localparam int CNT_W = $clog2(SKID_DEPTH) + 1;

  localparam int REF_PAIRS = REF_BINS / 2;
  localparam int REF_STREAM_PAIRS = REF_COARSE_BINS / 2;
  localparam int ENTRY_PAIRS = ENTRY_SLOTS / 2;
  localparam int ZENTRY_PAIRS = (TR_BINS_PER_CH - TR_ZENTRY_BASE) / 2;
  localparam int BIN_PAIRS = COARSE_BINS / 2;

  localparam logic [PAIR_W-1:0] SPAN_PAIR_BASE = PAIR_W'(TR_SPAN_BASE / 2);
  localparam logic [PAIR_W-1:0] GATE_PAIR_BASE = PAIR_W'(TR_GATE_BASE / 2);
  localparam logic [PAIR_W-1:0] ZENTRY_PAIR_BASE = PAIR_W'(TR_ZENTRY_BASE / 2);
  localparam logic [PAIR_W-1:0] ZOOM_PAIR_BASE = PAIR_W'(EV_ZOOM_BASE / 2);

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_REF    = 2'd1,
    PHASE_ZOOM   = 2'd2,
    PHASE_COARSE = 2'd3
  } phase_e;

  // The period's columns ride with every reference read, because the next
  // period can start before the last reference read of this one returns.
  typedef struct packed {
    logic              valid;
    logic              stream;
    logic              eng;
    seg_e              seg;
    logic [PAIR_W-1:0] pair;
    logic              last;
    logic              has_coarse;
    logic              has_zoom;
    logic [CTX_W-1:0]  zoom_ctx;
    job_t              job;
  } tag_t;

  // ==========================================================================
  // Issue counters
  // ==========================================================================

  phase_e                   phase_r;
  col_info_t                col_r;
  logic                     eng_r;
  logic      [ENG_CH_W-1:0] local_r;
  logic      [    CH_W-1:0] ch_r;
  seg_e                     seg_r;
  logic      [  PAIR_W-1:0] pair_r;
  logic      [   CNT_W-1:0] inflight_r;
  logic      [   CNT_W-1:0] fifo_count;

  logic                     credit;
  logic                     stream;
  logic                     issue;
  logic                     issue_ref;
  logic                     issue_bin;
  logic                     ref_end;
  logic                     seg_end;
  logic                     job_end;
  logic                     ch_end;
  logic                     period_end;

  // reference pairs that are not streamed need no FIFO room
  assign stream = (phase_r != PHASE_REF)
                  || (col_r.coarse.valid && pair_r < PAIR_W'(REF_STREAM_PAIRS));
  assign credit = (fifo_count + inflight_r) < CNT_W'(SKID_DEPTH);
  assign issue = (phase_r != PHASE_IDLE) && (credit || !stream);
  assign issue_ref = issue && (phase_r == PHASE_REF);
  assign issue_bin = issue && (phase_r != PHASE_REF);

  always_comb begin
    unique case (seg_r)
      SEG_SPAN_ENTRY: seg_end = (pair_r == PAIR_W'(ENTRY_PAIRS - 1));
      SEG_GATE_ENTRY: seg_end = (pair_r == PAIR_W'(ENTRY_PAIRS - 1));
      SEG_ZENTRY:     seg_end = (pair_r == PAIR_W'(ZENTRY_PAIRS - 1));
      default: begin
        seg_end = (phase_r == PHASE_ZOOM) ? (pair_r == PAIR_W'(ZOOM_PAIRS - 1))
                                          : (pair_r == PAIR_W'(BIN_PAIRS - 1));
      end
    endcase
  end

  assign ref_end = (pair_r == PAIR_W'(REF_PAIRS - 1));
  assign job_end = seg_end && (seg_r == SEG_BINS);
  assign ch_end  = (ch_r == CH_W'(NUM_CH - 1));

  always_comb begin
    unique case (phase_r)
      PHASE_REF:    period_end = ref_end && !col_r.zoom.valid && !col_r.coarse.valid;
      PHASE_ZOOM:   period_end = job_end && ch_end && !col_r.coarse.valid;
      PHASE_COARSE: period_end = job_end && ch_end;
      default:      period_end = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
      col_r   <= '0;
      eng_r   <= 1'b0;
      local_r <= '0;
      ch_r    <= '0;
      seg_r   <= SEG_SPAN_ENTRY;
      pair_r  <= '0;
    end else begin
      if (i_abort) begin
        col_r.coarse.drop <= 1'b1;
        col_r.zoom.drop   <= 1'b1;
      end

      unique case (phase_r)
        PHASE_IDLE: begin
          if (i_start) begin
            phase_r           <= PHASE_REF;
            col_r             <= i_col;
            col_r.coarse.drop <= i_col.coarse.drop || i_abort;
            col_r.zoom.drop   <= i_col.zoom.drop || i_abort;
            pair_r            <= '0;
          end
        end

        PHASE_REF: begin
          if (issue) begin
            if (!ref_end) begin
              pair_r <= pair_r + 1'b1;
            end else begin
              eng_r   <= 1'b0;
              local_r <= '0;
              ch_r    <= '0;
              pair_r  <= '0;
              if (col_r.zoom.valid) begin
                phase_r <= PHASE_ZOOM;
                seg_r   <= SEG_ZENTRY;
              end else if (col_r.coarse.valid) begin
                phase_r <= PHASE_COARSE;
                seg_r   <= SEG_SPAN_ENTRY;
              end else begin
                phase_r <= PHASE_IDLE;
              end
            end
          end
        end

        default: begin
          if (issue) begin
            if (!seg_end) begin
              pair_r <= pair_r + 1'b1;
            end else begin
              pair_r <= '0;
              unique case (seg_r)
                SEG_SPAN_ENTRY: seg_r <= SEG_GATE_ENTRY;
                SEG_GATE_ENTRY: seg_r <= SEG_BINS;
                SEG_ZENTRY:     seg_r <= SEG_BINS;
                default: begin
                  seg_r <= (phase_r == PHASE_ZOOM) ? SEG_ZENTRY : SEG_SPAN_ENTRY;
                  ch_r  <= ch_r + 1'b1;
                  if (local_r == ENG_CH_W'(CH_PER_ENG - 1)) begin
                    local_r <= '0;
                    eng_r   <= 1'b1;
                  end else begin
                    local_r <= local_r + 1'b1;
                  end
                end
              endcase

              // zoom jobs hand over to the coarse jobs of the period
              if (job_end && ch_end) begin
                eng_r <= 1'b0;
                local_r <= '0;
                ch_r <= '0;
                seg_r <= SEG_SPAN_ENTRY;
                phase_r <= (phase_r == PHASE_ZOOM && col_r.coarse.valid) ? PHASE_COARSE
                                                                          : PHASE_IDLE;
              end
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Read requests
  // ==========================================================================

  always_comb begin
    o_rd_valid        = '0;
    o_rd_valid[eng_r] = issue_bin;
    unique case (seg_r)
      SEG_SPAN_ENTRY: o_rd_pair = SPAN_PAIR_BASE + pair_r;
      SEG_GATE_ENTRY: o_rd_pair = GATE_PAIR_BASE + pair_r;
      SEG_ZENTRY:     o_rd_pair = ZENTRY_PAIR_BASE + pair_r;
      default:        o_rd_pair = (phase_r == PHASE_ZOOM) ? ZOOM_PAIR_BASE + pair_r : pair_r;
    endcase
  end

  assign o_rd_bank      = col_r.bank;
  assign o_rd_ch        = local_r;
  assign o_ref_rd_valid = issue_ref;
  assign o_ref_rd_bank  = col_r.bank;
  assign o_ref_rd_pair  = REF_PAIR_W'(pair_r);
  assign o_busy         = (phase_r != PHASE_IDLE);
  assign o_last_read    = issue && period_end;

  // ==========================================================================
  // Job descriptor
  // ==========================================================================

  job_t job_in;

  always_comb begin
    job_in      = '0;
    job_in.bank = col_r.bank;

    unique case (phase_r)
      PHASE_ZOOM: begin
        job_in.kind      = JOB_ZOOM;
        job_in.ch        = ch_r;
        job_in.ctx       = col_r.zoom.ctx;
        job_in.drop      = col_r.zoom.drop || i_abort;
        job_in.overrun   = col_r.zoom.overrun;
        job_in.col_first = (ch_r == '0);
        job_in.col_last  = ch_end;
        job_in.per_last  = ch_end && !col_r.coarse.valid;
        job_in.col_addr  = col_r.zoom.addr;
        job_in.col_seq   = col_r.zoom.seq;
      end
      default: begin
        job_in.kind     = (phase_r == PHASE_COARSE) ? JOB_COARSE : JOB_REF;
        job_in.ctx      = col_r.coarse.ctx;
        job_in.drop     = col_r.coarse.drop || i_abort;
        job_in.overrun  = col_r.coarse.overrun;
        job_in.col_addr = col_r.coarse.addr;
        job_in.col_seq  = col_r.coarse.seq;
        if (phase_r == PHASE_COARSE) begin
          job_in.ch        = ch_r;
          job_in.col_first = (ch_r == '0);
          job_in.col_last  = ch_end;
          job_in.per_last  = ch_end;
        end
      end
    endcase
  end

  // ==========================================================================
  // Tags for the fixed read latency
  // ==========================================================================

  tag_t [HIST_RD_LAT-1:0] tag_r;
  tag_t                   tag_in;
  tag_t                   tag_out;
  logic                   tag_busy;

  always_comb begin
    tag_in            = '0;
    tag_in.valid      = issue;
    tag_in.stream     = stream;
    tag_in.eng        = eng_r;
    tag_in.seg        = issue_ref ? SEG_BINS : seg_r;
    tag_in.pair       = pair_r;
    tag_in.last       = issue_ref ? (pair_r == PAIR_W'(REF_STREAM_PAIRS - 1)) : job_end;
    tag_in.has_coarse = col_r.coarse.valid;
    tag_in.has_zoom   = col_r.zoom.valid;
    tag_in.zoom_ctx   = col_r.zoom.ctx;
    tag_in.job        = job_in;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r[0] <= tag_in;
      for (int stage = 1; stage < HIST_RD_LAT; stage++) begin
        tag_r[stage]          <= tag_r[stage-1];
        tag_r[stage].job.drop <= tag_r[stage-1].job.drop || i_abort;
      end
    end
  end

  assign tag_out = tag_r[HIST_RD_LAT-1];

  always_comb begin
    tag_busy = 1'b0;
    for (int stage = 0; stage < HIST_RD_LAT; stage++) begin
      tag_busy = tag_busy || tag_r[stage].valid;
    end
  end

  // streamed reads in flight, from issue until written to the FIFO
  logic push;

  assign push = tag_out.valid && tag_out.stream;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + CNT_W'(issue && stream) - CNT_W'(push);
    end
  end

  // ==========================================================================
  // Reference statistics
  // ==========================================================================

  logic ref_valid;
  logic no_ref_coarse;
  logic no_ref_zoom;
  logic ref_busy;

  assign ref_valid = tag_out.valid && (tag_out.job.kind == JOB_REF);

  bk_dsp_ref u_ref (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx          (i_ctx),
      .i_valid        (ref_valid),
      .i_pair         (REF_PAIR_W'(tag_out.pair)),
      .i_hist         (i_ref_rd_hist),
      .i_bank         (tag_out.job.bank),
      .i_has_coarse   (tag_out.has_coarse),
      .i_has_zoom     (tag_out.has_zoom),
      .i_coarse_ctx   (tag_out.job.ctx),
      .i_zoom_ctx     (tag_out.zoom_ctx),
      .o_no_ref_coarse(no_ref_coarse),
      .o_no_ref_zoom  (no_ref_zoom),
      .o_busy         (ref_busy),
      .o_ref_zs       (o_ref_zs),
      .o_t0_valid     (o_t0_valid),
      .o_t0           (o_t0)
  );

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  rd_beat_t beat_in;

  always_comb begin
    beat_in          = '0;
    beat_in.job      = tag_out.job;
    beat_in.job.drop = tag_out.job.drop || i_abort;
    beat_in.seg      = tag_out.seg;
    beat_in.pair     = tag_out.pair;
    beat_in.last     = tag_out.last;

    if (tag_out.job.kind == JOB_REF) begin
      beat_in.hist = i_ref_rd_hist;
    end else begin
      beat_in.job.no_ref = (tag_out.job.kind == JOB_ZOOM) ? no_ref_zoom : no_ref_coarse;
      beat_in.trunc      = i_rd_trunc[tag_out.eng];

      // entry pairs exist only in the truncation memory
      if (tag_out.seg == SEG_BINS) begin
        beat_in.hist = i_rd_hist[tag_out.eng];
      end
    end
  end

  bk_dsp_fifo #(
      .DEPTH(SKID_DEPTH)
  ) u_fifo (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_push    (push),
      .i_beat    (beat_in),
      .i_drop_all(i_abort),
      .o_valid   (o_valid),
      .i_ready   (i_ready),
      .o_beat    (o_beat),
      .o_count   (fifo_count)
  );

  assign o_pending = tag_busy || ref_busy || o_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (NUM_CH % 2 != 0 || NUM_CH / 2 > ENG_CH_MAX) begin : g_bad_num_ch
    $error("NUM_CH must be even and at most %0d", 2 * ENG_CH_MAX);
  end
  if (EV_ZOOM_BASE != TR_ZOOM_BASE) begin : g_bad_layout
    $error("zoom bins must share their pairs in both memories");
  end

  for (genvar eng = 0; eng < NUM_ENG; eng++) begin : g_chk
    a_rd_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[eng] == (tag_out.valid && tag_out.job.kind != JOB_REF
                          && tag_out.eng == 1'(eng)));
  end

  a_ref_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ref_rd_valid == ref_valid);
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_count + inflight_r <= CNT_W'(SKID_DEPTH));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == PHASE_IDLE);
  a_channel_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r inside {PHASE_ZOOM, PHASE_COARSE}
    |-> ch_r == CH_W'(eng_r) * CH_W'(CH_PER_ENG) + CH_W'(local_r));
  a_zoom_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_ZOOM |-> seg_r inside {SEG_ZENTRY, SEG_BINS});
  a_coarse_segments :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_COARSE |-> seg_r != SEG_ZENTRY);
`endif

endmodule

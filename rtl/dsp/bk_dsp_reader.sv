// ============================================================================
// bk_dsp_reader.sv : bank reader for one column
// ============================================================================

module bk_dsp_reader
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input ctx_t [NUM_CTX-1:0] i_ctx,
    input logic               i_abort,

    // column to read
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

    // bin stream
    output logic     o_valid,
    input  logic     i_ready,
    output rd_beat_t o_beat
);

  localparam int CH_PER_ENG = NUM_CH / 2;
  localparam int SKID_DEPTH = HIST_RD_LAT + 2;
  localparam int CNT_W = $clog2(SKID_DEPTH) + 1;

  localparam int REF_PAIRS = REF_COARSE_BINS / 2;
  localparam int ENTRY_PAIRS = ENTRY_SLOTS / 2;
  localparam int BIN_PAIRS = COARSE_BINS / 2;

  localparam logic [PAIR_W-1:0] SPAN_PAIR_BASE = PAIR_W'(TR_SPAN_BASE / 2);
  localparam logic [PAIR_W-1:0] GATE_PAIR_BASE = PAIR_W'(TR_GATE_BASE / 2);

  typedef enum logic [1:0] {
    PHASE_IDLE   = 2'd0,
    PHASE_REF    = 2'd1,
    PHASE_COARSE = 2'd2
  } phase_e;

  typedef struct packed {
    logic              valid;
    logic              is_ref;
    logic              eng;
    logic [CH_W-1:0]   ch;
    seg_e              seg;
    logic [PAIR_W-1:0] pair;
    logic              last;
    col_info_t         col;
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
  logic                     issue_ref;
  logic                     issue_bin;
  logic                     seg_end;
  logic                     job_end;
  logic                     col_end;
  logic                     ref_end;

  assign credit = (fifo_count + inflight_r) < CNT_W'(SKID_DEPTH);
  assign issue_ref = (phase_r == PHASE_REF) && credit;
  assign issue_bin = (phase_r == PHASE_COARSE) && credit;

  assign ref_end = (pair_r == PAIR_W'(REF_PAIRS - 1));
  assign seg_end = (seg_r == SEG_BINS) ? (pair_r == PAIR_W'(BIN_PAIRS - 1))
                                       : (pair_r == PAIR_W'(ENTRY_PAIRS - 1));
  assign job_end = seg_end && (seg_r == SEG_BINS);
  assign col_end = job_end && (ch_r == CH_W'(NUM_CH - 1));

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
        col_r.drop <= 1'b1;
      end

      unique case (phase_r)
        PHASE_IDLE: begin
          if (i_start) begin
            phase_r    <= PHASE_REF;
            col_r      <= i_col;
            col_r.drop <= i_col.drop || i_abort;
            pair_r     <= '0;
          end
        end
        PHASE_REF: begin
          if (issue_ref) begin
            if (ref_end) begin
              phase_r <= PHASE_COARSE;
              eng_r   <= 1'b0;
              local_r <= '0;
              ch_r    <= '0;
              seg_r   <= SEG_SPAN_ENTRY;
              pair_r  <= '0;
            end else begin
              pair_r <= pair_r + 1'b1;
            end
          end
        end
        PHASE_COARSE: begin
          if (issue_bin) begin
            if (!seg_end) begin
              pair_r <= pair_r + 1'b1;
            end else begin
              pair_r <= '0;
              unique case (seg_r)
                SEG_SPAN_ENTRY: seg_r <= SEG_GATE_ENTRY;
                SEG_GATE_ENTRY: seg_r <= SEG_BINS;
                default: begin
                  seg_r <= SEG_SPAN_ENTRY;
                  ch_r  <= ch_r + 1'b1;
                  if (local_r == ENG_CH_W'(CH_PER_ENG - 1)) begin
                    local_r <= '0;
                    eng_r   <= 1'b1;
                  end else begin
                    local_r <= local_r + 1'b1;
                  end
                end
              endcase
              if (col_end) begin
                phase_r <= PHASE_IDLE;
              end
            end
          end
        end
        default: begin
          phase_r <= PHASE_IDLE;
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
      default:        o_rd_pair = pair_r;
    endcase
  end

  assign o_rd_bank      = col_r.bank;
  assign o_rd_ch        = local_r;
  assign o_ref_rd_valid = issue_ref;
  assign o_ref_rd_bank  = col_r.bank;
  assign o_ref_rd_pair  = REF_PAIR_W'(pair_r);
  assign o_busy         = (phase_r != PHASE_IDLE);
  assign o_last_read    = issue_bin && col_end;

  // ==========================================================================
  // Tags for the fixed read latency
  // ==========================================================================

  tag_t [HIST_RD_LAT-1:0] tag_r;
  tag_t                   tag_in;
  tag_t                   tag_out;

  always_comb begin
    tag_in          = '0;
    tag_in.valid    = issue_ref || issue_bin;
    tag_in.is_ref   = issue_ref;
    tag_in.eng      = eng_r;
    tag_in.ch       = ch_r;
    tag_in.seg      = seg_r;
    tag_in.pair     = pair_r;
    tag_in.last     = issue_ref ? ref_end : job_end;
    tag_in.col      = col_r;
    tag_in.col.drop = col_r.drop || i_abort;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else begin
      tag_r[0] <= tag_in;
      for (int stage = 1; stage < HIST_RD_LAT; stage++) begin
        tag_r[stage]          <= tag_r[stage-1];
        tag_r[stage].col.drop <= tag_r[stage-1].col.drop || i_abort;
      end
    end
  end

  assign tag_out = tag_r[HIST_RD_LAT-1];

  // reads in flight, from issue until written to the FIFO
  logic push;

  assign push = tag_out.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      inflight_r <= inflight_r + CNT_W'(issue_ref || issue_bin) - CNT_W'(push);
    end
  end

  // ==========================================================================
  // Reference result
  // ==========================================================================

  // Tracking whether any count reaches ref_min is the same test as comparing
  // the largest count, without keeping the maximum.
  logic   ref_hit;
  logic   ref_found_r;
  count_t ref_min;

  assign ref_min = i_ctx[tag_out.col.ctx].ref_min;
  assign ref_hit = (i_ref_rd_hist[0] >= ref_min) || (i_ref_rd_hist[1] >= ref_min);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_found_r <= 1'b0;
    end else if (tag_out.valid && tag_out.is_ref) begin
      ref_found_r <= ref_hit || (ref_found_r && tag_out.pair != '0);
    end
  end

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  rd_beat_t beat_in;

  always_comb begin
    beat_in              = '0;
    beat_in.job.ctx      = tag_out.col.ctx;
    beat_in.job.drop     = tag_out.col.drop || i_abort;
    beat_in.job.overrun  = tag_out.col.overrun;
    beat_in.job.col_addr = tag_out.col.addr;
    beat_in.job.col_seq  = tag_out.col.seq;
    beat_in.seg          = tag_out.seg;
    beat_in.pair         = tag_out.pair;
    beat_in.last         = tag_out.last;

    if (tag_out.is_ref) begin
      beat_in.job.kind = JOB_REF;
      beat_in.seg      = SEG_BINS;
      beat_in.hist     = i_ref_rd_hist;
    end else begin
      beat_in.job.kind      = JOB_COARSE;
      beat_in.job.ch        = tag_out.ch;
      beat_in.job.no_ref    = !ref_found_r || !i_ctx[tag_out.col.ctx].ref_enable;
      beat_in.job.col_first = (tag_out.ch == '0);
      beat_in.job.col_last  = (tag_out.ch == CH_W'(NUM_CH - 1));
      beat_in.trunc         = i_rd_trunc[tag_out.eng];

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

  assign o_pending = (inflight_r != '0) || o_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (NUM_CH % 2 != 0 || NUM_CH / 2 > ENG_CH_MAX) begin : g_bad_num_ch
    $error("NUM_CH must be even and at most %0d", 2 * ENG_CH_MAX);
  end

  for (genvar eng = 0; eng < NUM_ENG; eng++) begin : g_chk
    a_rd_return :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid[eng] == (tag_out.valid && !tag_out.is_ref && tag_out.eng == 1'(eng)));
  end

  a_ref_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_ref_rd_valid == (tag_out.valid && tag_out.is_ref));
  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fifo_count + inflight_r <= CNT_W'(SKID_DEPTH));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == PHASE_IDLE);
  a_channel_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    phase_r == PHASE_COARSE |-> ch_r == CH_W'(eng_r) * CH_W'(CH_PER_ENG) + CH_W'(local_r));
`endif

endmodule

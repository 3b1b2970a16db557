// ============================================================================
// bk_dsp_sched.sv : DSP job order and bank reader
// ============================================================================

module bk_dsp_sched
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input dsp_ctx_t [NUM_CTX-1:0] i_ctx,

    // abort drops the columns being processed
    input logic i_abort,

    // periods that have ended
    input  logic            i_col_done,
    input  col_info_t       i_col_info,
    input  logic      [1:0] i_released,
    output logic      [1:0] o_bank_done,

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

    // reference window start per bank and zoom column sums
    output logic      [1:0][REF_ZS_W-1:0] o_ref_zs,
    output logic                          o_t0_valid,
    output t0_stats_t                     o_t0,

    // bin stream to the pile-up unit
    output logic     o_valid,
    input  logic     i_ready,
    output rd_beat_t o_beat,

    output logic o_busy
);

  localparam int QUEUE_DEPTH = 2;
  localparam int WAIT_W = $clog2(RELEASE_WAIT + 1);

  // ==========================================================================
  // Period queue
  // ==========================================================================

  col_info_t [QUEUE_DEPTH-1:0]             queue_info_r;
  logic      [QUEUE_DEPTH-1:0][WAIT_W-1:0] queue_wait_r;
  logic                                    wr_ptr_r;
  logic                                    rd_ptr_r;
  logic      [            1:0]             count_r;
  logic                                    running_r;

  logic                                    reader_busy;
  logic                                    last_read;
  logic                                    pending;
  logic                                    head_ready;
  logic                                    start;
  col_info_t                               head;

  assign head = queue_info_r[rd_ptr_r];
  assign head_ready = (count_r != '0) && !running_r && (queue_wait_r[rd_ptr_r] == '0)
                      && i_released[head.bank];
  assign start = head_ready && !reader_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_info_r <= '0;
      queue_wait_r <= '0;
      wr_ptr_r     <= 1'b0;
      rd_ptr_r     <= 1'b0;
      count_r      <= '0;
      running_r    <= 1'b0;
    end else begin
      // release wait and abort per entry
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        if (queue_wait_r[entry] != '0) begin
          queue_wait_r[entry] <= queue_wait_r[entry] - 1'b1;
        end
        if (i_abort) begin
          queue_info_r[entry].coarse.drop <= 1'b1;
          queue_info_r[entry].zoom.drop   <= 1'b1;
        end
      end

      if (i_col_done) begin
        queue_info_r[wr_ptr_r]             <= i_col_info;
        queue_info_r[wr_ptr_r].coarse.drop <= i_col_info.coarse.drop || i_abort;
        queue_info_r[wr_ptr_r].zoom.drop   <= i_col_info.zoom.drop || i_abort;
        queue_wait_r[wr_ptr_r]             <= WAIT_W'(RELEASE_WAIT - 1);
        wr_ptr_r                           <= !wr_ptr_r;
      end

      if (start) begin
        running_r <= 1'b1;
      end else if (last_read) begin
        running_r <= 1'b0;
        rd_ptr_r  <= !rd_ptr_r;
      end

      count_r <= count_r + 2'(i_col_done) - 2'(last_read);
    end
  end

  // ==========================================================================
  // Bank done
  // ==========================================================================

  logic [1:0] bank_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_done_r <= '0;
    end else begin
      bank_done_r            <= '0;
      bank_done_r[head.bank] <= last_read;
    end
  end

  assign o_bank_done = bank_done_r;

  // ==========================================================================
  // Bank reader
  // ==========================================================================

  bk_dsp_reader #(
      .NUM_CH(NUM_CH)
  ) u_reader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (i_ctx),
      .i_abort       (i_abort),
      .i_start       (start),
      .i_col         (head),
      .o_busy        (reader_busy),
      .o_last_read   (last_read),
      .o_pending     (pending),
      .o_rd_valid    (o_rd_valid),
      .o_rd_bank     (o_rd_bank),
      .o_rd_ch       (o_rd_ch),
      .o_rd_pair     (o_rd_pair),
      .i_rd_valid    (i_rd_valid),
      .i_rd_hist     (i_rd_hist),
      .i_rd_trunc    (i_rd_trunc),
      .o_ref_rd_valid(o_ref_rd_valid),
      .o_ref_rd_bank (o_ref_rd_bank),
      .o_ref_rd_pair (o_ref_rd_pair),
      .i_ref_rd_valid(i_ref_rd_valid),
      .i_ref_rd_hist (i_ref_rd_hist),
      .o_ref_zs      (o_ref_zs),
      .o_t0_valid    (o_t0_valid),
      .o_t0          (o_t0),
      .o_valid       (o_valid),
      .i_ready       (i_ready),
      .o_beat        (o_beat)
  );

  assign o_busy = (count_r != '0) || reader_busy || pending;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_col_done |-> count_r < 2'(QUEUE_DEPTH) || last_read);
  a_queue_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'(QUEUE_DEPTH));
  a_last_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last_read |-> running_r);
  a_bank_done_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bank_done));
  a_start_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> i_released[head.bank]);
`endif

endmodule

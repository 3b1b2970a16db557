// ============================================================================
// tb_shot_seq.sv : shot sequencer test wrapper
// ============================================================================

module tb_shot_seq
  import bk_pkg::*;
#(
    parameter int MIN_INTERVAL = RATE_MIN_INTERVAL,
    parameter int BUCKET_DEPTH = RATE_BUCKET_DEPTH,
    parameter int REFILL_CYC   = RATE_REFILL_CYC
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic                   i_enable,
    input logic                   i_stop,
    input logic                   i_abort,
    input logic                   i_dither_en,
    input logic     [       15:0] i_dither_seed,
    input seq_ctx_t [NUM_CTX-1:0] i_ctx,
    input logic     [  CTX_W-1:0] i_ctx_cur,
    input logic                   i_init_done,
    input logic     [        1:0] i_bank_clear,

    // requests that must land in the cycle of an output event
    input logic i_stop_on_strobe,
    input logic i_abort_on_strobe,
    input logic i_abort_on_trig,

    output logic       [NUM_CTX-1:0] o_ctx_busy,
    output logic                     o_col_boundary,
    output logic                     o_laser_trig,
    output logic       [  COL_W-1:0] o_column,
    output logic                     o_shot_start,
    output shot_t                    o_shot,
    output logic                     o_acq_bank,
    output logic                     o_col_done,
    output col_info_t                o_col_info,
    output seq_state_e               o_state,
    output logic       [CNT32_W-1:0] o_idle_cycles,
    output logic                     o_overrun,
    output logic                     o_stopped,
    output logic                     o_lost_valid,
    output logic       [        1:0] o_lost_count,
    output logic                     o_stop_seen,
    output logic                     o_abort_seen,
    output logic                     o_activity
);

  logic stop;
  logic abort;

  assign stop = i_stop || (i_stop_on_strobe && o_col_boundary);
  assign abort = i_abort || (i_abort_on_strobe && o_col_boundary)
                 || (i_abort_on_trig && o_laser_trig);

  assign o_stop_seen = stop;
  assign o_abort_seen = abort;

  // The testbench samples the outputs only in cycles with activity, which
  // keeps Python out of the quiet cycles between shots.
  logic       [NUM_CTX-1:0] busy_q;
  seq_state_e               state_q;

  always_ff @(posedge i_clk) begin
    busy_q  <= o_ctx_busy;
    state_q <= o_state;
  end

  assign o_activity = o_col_boundary || o_shot_start || o_col_done || o_overrun || o_stopped
                      || o_lost_valid
                      || stop || abort || !i_rst_n || (o_ctx_busy != busy_q)
                      || (o_state != state_q);

  bk_shot_seq #(
      .MIN_INTERVAL(MIN_INTERVAL),
      .BUCKET_DEPTH(BUCKET_DEPTH),
      .REFILL_CYC  (REFILL_CYC)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_stop        (stop),
      .i_abort       (abort),
      .i_dither_en   (i_dither_en),
      .i_dither_seed (i_dither_seed),
      .i_ctx         (i_ctx),
      .i_ctx_cur     (i_ctx_cur),
      .o_ctx_busy    (o_ctx_busy),
      .o_col_boundary(o_col_boundary),
      .i_init_done   (i_init_done),
      .i_bank_clear  (i_bank_clear),
      .o_laser_trig  (o_laser_trig),
      .o_column      (o_column),
      .o_shot_start  (o_shot_start),
      .o_shot        (o_shot),
      .o_acq_bank    (o_acq_bank),
      .o_col_done    (o_col_done),
      .o_col_info    (o_col_info),
      .o_state       (o_state),
      .o_idle_cycles (o_idle_cycles),
      .o_overrun     (o_overrun),
      .o_stopped     (o_stopped),
      .o_lost_valid  (o_lost_valid),
      .o_lost_count  (o_lost_count)
  );

endmodule

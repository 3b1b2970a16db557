// ============================================================================
// bk_period_track.sv : periods in flight, busy slots and bank state
// ============================================================================

module bk_period_track
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // periods between the scheduler and the range estimator
    input  logic      i_col_done,
    input  col_info_t i_col_info,
    input  logic      i_per_done,
    input  logic      i_abort,
    output logic      o_flight_abort,

    // reference job taken by the canceller
    input logic                  i_lam_valid,
    input logic                  i_lam_ready,
    input job_kind_e             i_lam_kind,
    input logic      [CTX_W-1:0] i_lam_ctx,
    input logic                  i_xt_busy,

    // context slots
    input  logic [NUM_CTX-1:0] i_seq_ctx_busy,
    output logic [NUM_CTX-1:0] o_ctx_busy,

    // bank state of both engines and the reference histogram
    input  logic [NUM_ENG-1:0][1:0] i_eng_released,
    input  logic [        1:0]      i_ref_released,
    input  logic [NUM_ENG-1:0][1:0] i_eng_cleared,
    input  logic [        1:0]      i_ref_cleared,
    input  logic [NUM_ENG-1:0]      i_eng_init_done,
    input  logic [NUM_ENG-1:0][1:0] i_admit_pending,
    input  logic [        1:0]      i_ing_pending,
    output logic [NUM_ENG-1:0][1:0] o_eng_pending,
    output logic [        1:0]      o_released,
    output logic [        1:0]      o_bank_clear,
    output logic                    o_init_done
);

  // ==========================================================================
  // Periods in flight
  // ==========================================================================

  // A period stays in flight from its col_done until the range estimator
  // closes it. Until then the contexts of its columns are busy and its bank
  // does not count as cleared, because the scheduler frees the bank at its
  // last read while the period's beats are still in the pipelines. At most
  // two periods are in flight: the next boundary waits for the older one.
  localparam int FLIGHT = 2;

  logic      [ FLIGHT-1:0] flight_valid_r;
  col_info_t [ FLIGHT-1:0] flight_info_r;
  logic                    flight_abort_r;
  logic      [        1:0] flight_banks;
  logic      [NUM_CTX-1:0] flight_ctxs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_valid_r <= '0;
      flight_info_r  <= '0;
      flight_abort_r <= 1'b0;
    end else begin
      // pop the oldest, then push behind what is left
      if (i_per_done) begin
        flight_valid_r[0] <= flight_valid_r[1];
        flight_info_r[0]  <= flight_info_r[1];
        flight_valid_r[1] <= 1'b0;
      end

      if (i_col_done) begin
        if (i_per_done ? !flight_valid_r[1] : !flight_valid_r[0]) begin
          flight_valid_r[0] <= 1'b1;
          flight_info_r[0]  <= i_col_info;
        end else begin
          flight_valid_r[1] <= 1'b1;
          flight_info_r[1]  <= i_col_info;
        end
      end

      // an abort drops every period in flight, also beats past the scheduler
      if (i_abort && (|flight_valid_r || i_col_done)) begin
        flight_abort_r <= 1'b1;
      end else if (flight_valid_r == '0 && !i_col_done) begin
        flight_abort_r <= 1'b0;
      end
    end
  end

  always_comb begin
    flight_banks = '0;
    flight_ctxs  = '0;
    for (int f = 0; f < FLIGHT; f++) begin
      if (flight_valid_r[f]) begin
        flight_banks[flight_info_r[f].bank] = 1'b1;
        if (flight_info_r[f].coarse.valid) begin
          flight_ctxs[flight_info_r[f].coarse.ctx] = 1'b1;
        end
        if (flight_info_r[f].zoom.valid) begin
          flight_ctxs[flight_info_r[f].zoom.ctx] = 1'b1;
        end
      end
    end
  end

  assign o_flight_abort = flight_abort_r;

  // ==========================================================================
  // Canceller slot
  // ==========================================================================

  // The canceller reads its column's fields from the slot of the reference
  // job until the adaptation batch is done, which can be after the period
  // has left the range estimator. That slot is held while it is busy.
  logic [  CTX_W-1:0] xt_ctx_r;
  logic [NUM_CTX-1:0] xt_ctxs;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xt_ctx_r <= '0;
    end else if (i_lam_valid && i_lam_ready && i_lam_kind == JOB_REF) begin
      xt_ctx_r <= i_lam_ctx;
    end
  end

  always_comb begin
    xt_ctxs = '0;
    if (i_xt_busy) begin
      xt_ctxs[xt_ctx_r] = 1'b1;
    end
  end

  // ==========================================================================
  // Slots and banks
  // ==========================================================================

  assign o_ctx_busy   = i_seq_ctx_busy | flight_ctxs | xt_ctxs;

  assign o_released   = i_eng_released[0] & i_eng_released[1] & i_ref_released;
  assign o_bank_clear = i_eng_cleared[0] & i_eng_cleared[1] & i_ref_cleared & ~flight_banks;
  assign o_init_done  = &i_eng_init_done;

  // items of each bank still ahead of an engine
  for (genvar e = 0; e < NUM_ENG; e++) begin : g_pending
    assign o_eng_pending[e] = i_admit_pending[e] | i_ing_pending;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // in-flight periods never exceed two
  a_flight_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_col_done && !i_per_done |-> !flight_valid_r[1]);

  // every closed period was in flight
  a_flight_close :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_per_done |-> flight_valid_r[0]);
`endif

endmodule

// ============================================================================
// bk_abort_drop.sv : drop flags of aborted jobs past the scheduler
// ============================================================================

module bk_abort_drop
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_flight_abort,

    // matched filter to peak detector
    input  logic i_beat_valid,
    input  logic i_beat_ready,
    input  logic i_beat_drop,
    input  logic i_beat_last,
    output logic o_beat_drop,

    // peak detector to range estimator
    input  logic       i_item_valid,
    input  logic       i_item_ready,
    input  item_kind_e i_item_kind,
    input  logic       i_item_drop,
    input  logic       i_item_double_talk,
    output logic       o_item_drop,
    output logic       o_item_double_talk
);

  // ==========================================================================
  // Beats at the peak detector
  // ==========================================================================

  // A beat held at the peak detector keeps the drop it was first offered
  // with, so the abort never changes a beat in mid-handshake.
  logic beat_held_r;
  logic beat_abort_r;
  logic beat_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_held_r  <= 1'b0;
      beat_abort_r <= 1'b0;
    end else begin
      beat_held_r  <= i_beat_valid && !i_beat_ready;
      beat_abort_r <= beat_abort;
    end
  end

  assign beat_abort  = beat_held_r ? beat_abort_r : i_flight_abort;
  assign o_beat_drop = i_beat_drop | beat_abort;

  // ==========================================================================
  // Items at the range estimator
  // ==========================================================================

  // The peak detector keeps the drop flag of a job's first beat and skips
  // the bins of its later dropped beats, so a job that is open there at an
  // abort arrives with part of its bins and drop clear. Every job whose
  // first item is offered after the abort is therefore dropped here, and
  // the flag is held until its job end is taken.
  logic item_open_r;
  logic item_abort_r;
  logic item_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_open_r  <= 1'b0;
      item_abort_r <= 1'b0;
    end else if (i_item_valid && i_item_ready && (i_item_kind == ITEM_JOB_END)) begin
      item_open_r <= 1'b0;
    end else if (i_item_valid && !item_open_r) begin
      item_open_r  <= 1'b1;
      item_abort_r <= i_flight_abort;
    end
  end

  assign item_abort         = item_open_r ? item_abort_r : i_flight_abort;
  assign o_item_drop        = i_item_drop | item_abort;
  assign o_item_double_talk = i_item_double_talk && !item_abort;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A job whose beats reach the peak detector partly dropped, because the
  // abort came while it was open, reaches the range estimator dropped. Its
  // column then ends with a dropped end record rather than with part of its
  // bins. The flag of each job is queued from its last beat to its job end.
  logic beat_take;
  logic beat_open_r;
  logic beat_first_drop_r;
  logic beat_mixed_r;
  logic beat_mixed;
  logic item_end_take;
  logic item_end_mixed;
  bit   mixed_queue   [$];

  assign beat_take     = i_beat_valid && i_beat_ready;
  assign beat_mixed    = beat_mixed_r || (beat_open_r && (o_beat_drop != beat_first_drop_r));
  assign item_end_take = i_item_valid && i_item_ready && (i_item_kind == ITEM_JOB_END);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_open_r  <= 1'b0;
      beat_mixed_r <= 1'b0;
      mixed_queue.delete();
    end else begin
      if (beat_take) begin
        if (!beat_open_r) begin
          beat_first_drop_r <= o_beat_drop;
        end
        beat_open_r  <= !i_beat_last;
        beat_mixed_r <= !i_beat_last && beat_mixed;
        if (i_beat_last) begin
          mixed_queue.push_back(beat_mixed);
        end
      end
      if (item_end_take && (mixed_queue.size() != 0)) begin
        void'(mixed_queue.pop_front());
      end
    end
  end

  always_comb begin
    item_end_mixed = (mixed_queue.size() != 0) && mixed_queue[0];
  end

  a_split_job_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_end_take && item_end_mixed |-> o_item_drop);

  a_job_end_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    item_end_take |-> mixed_queue.size() != 0);
`endif

endmodule

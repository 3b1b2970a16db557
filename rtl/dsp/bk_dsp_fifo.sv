// ============================================================================
// bk_dsp_fifo.sv : bank reader output skid FIFO
// ============================================================================

module bk_dsp_fifo
  import bk_pkg::*;
#(
    parameter int DEPTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // write side, no backpressure
    input logic     i_push,
    input rd_beat_t i_beat,

    // marks every stored beat as dropped
    input logic i_drop_all,

    // read side
    output logic                       o_valid,
    input  logic                       i_ready,
    output rd_beat_t                   o_beat,
    output logic     [$clog2(DEPTH):0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);

  rd_beat_t [DEPTH-1:0] mem_r;
  logic     [PTR_W-1:0] wr_ptr_r;
  logic     [PTR_W-1:0] rd_ptr_r;
  logic     [  PTR_W:0] count_r;
  logic                 pop;

  assign pop = o_valid && i_ready;

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_r <= '0;
    end else begin
      // the presented beat stays stable, only the beats behind it change
      if (i_drop_all) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (!(o_valid && rd_ptr_r == PTR_W'(i))) begin
            mem_r[i].job.drop <= 1'b1;
          end
        end
      end
      if (i_push) begin
        mem_r[wr_ptr_r]          <= i_beat;
        mem_r[wr_ptr_r].job.drop <= i_beat.job.drop || i_drop_all;
      end
    end
  end

  // ==========================================================================
  // Pointers
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= (wr_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_r <= (rd_ptr_r == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(pop);
    end
  end

  assign o_valid = (count_r != '0);
  assign o_beat  = mem_r[rd_ptr_r];
  assign o_count = count_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r < (PTR_W + 1)'(DEPTH)) || pop);
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));
  a_hold_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_beat));
`endif
// verilog_format: on

endmodule

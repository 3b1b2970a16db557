// ============================================================================
// bk_skid.sv : two-entry output buffer of a stalling pipeline
// ============================================================================

module bk_skid #(
    parameter type T = logic
) (
    input logic i_clk,
    input logic i_rst_n,

    // pipeline side, a push is never refused while o_full is low
    input  logic i_push,
    input  T     i_data,
    output logic o_full,

    // output handshake
    output logic o_valid,
    input  logic i_ready,
    output T     o_data
);

  localparam int DEPTH = 2;
  localparam logic [1:0] FULL = 2'(unsigned'(DEPTH));

  T           entry_r [DEPTH];
  logic [1:0] count_r;
  logic       write_r;
  logic       read_r;
  logic       pop;

  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      write_r <= 1'b0;
      read_r  <= 1'b0;
    end else begin
      count_r <= count_r + 2'(i_push) - 2'(pop);
      if (i_push) begin
        write_r <= !write_r;
      end
      if (pop) begin
        read_r <= !read_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_r] <= i_data;
    end
  end

  assign o_full  = (count_r == FULL);
  assign o_valid = (count_r != '0);
  assign o_data  = entry_r[read_r];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_push && !pop && o_full));

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule

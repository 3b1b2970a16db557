// ============================================================================
// bk_ingress_count_check.sv : order and port error counter assertions
// ============================================================================

module bk_ingress_count_check
  import bk_pkg::*;
#(
    parameter int LANES = 33
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_cnt_clear,

    // errors and counters of every channel lane and the reference lane
    input logic [LANES-1:0]              i_order_err,
    input logic [LANES-1:0]              i_port_err,
    input logic [LANES-1:0][CNT32_W-1:0] i_order_count,
    input logic [LANES-1:0][CNT32_W-1:0] i_port_count
);

  for (genvar c = 0; c < LANES; c++) begin : g_lane
    bk_count_check #(
        .CLEAR_KEEPS_STEP(1'b1)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_cnt_clear),
        .i_step (i_order_err[c]),
        .i_count(i_order_count[c])
    );

    bk_count_check #(
        .CLEAR_KEEPS_STEP(1'b1)
    ) u_port (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_cnt_clear),
        .i_step (i_port_err[c]),
        .i_count(i_port_count[c])
    );
  end

endmodule

bind bk_ingress bk_ingress_count_check #(
    .LANES(NUM_CH + 1)
) u_count_check (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_cnt_clear  (i_cnt_clear),
    .i_order_err  (order_err),
    .i_port_err   (port_err),
    .i_order_count(order_count_r),
    .i_port_count (port_count_r)
);

// ============================================================================
// tb_common.sv : testbench top of the RAM wrappers and skid buffer
// ============================================================================

module tb_common #(
    parameter int DEPTH_1P = 24,
    parameter int WIDTH_1P = 12,
    parameter int DEPTH_2P = 40,
    parameter int WIDTH_2P = 20,
    parameter int SKID_W   = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // single-port RAM
    input  logic                        i_1p_en,
    input  logic                        i_1p_we,
    input  logic [$clog2(DEPTH_1P)-1:0] i_1p_addr,
    input  logic [        WIDTH_1P-1:0] i_1p_wdata,
    output logic [        WIDTH_1P-1:0] o_1p_rdata,

    // two-port RAM
    input  logic                        i_a_en,
    input  logic                        i_a_we,
    input  logic [$clog2(DEPTH_2P)-1:0] i_a_addr,
    input  logic [        WIDTH_2P-1:0] i_a_wdata,
    output logic [        WIDTH_2P-1:0] o_a_rdata,
    input  logic                        i_b_en,
    input  logic                        i_b_we,
    input  logic [$clog2(DEPTH_2P)-1:0] i_b_addr,
    input  logic [        WIDTH_2P-1:0] i_b_wdata,
    output logic [        WIDTH_2P-1:0] o_b_rdata,

    // skid buffer
    input  logic              i_push,
    input  logic [SKID_W-1:0] i_data,
    output logic              o_full,
    output logic              o_valid,
    input  logic              i_ready,
    output logic [SKID_W-1:0] o_data
);

  typedef logic [SKID_W-1:0] skid_word_t;

  bk_ram_1p #(
      .DEPTH(DEPTH_1P),
      .WIDTH(WIDTH_1P)
  ) u_ram_1p (
      .i_clk  (i_clk),
      .i_en   (i_1p_en),
      .i_we   (i_1p_we),
      .i_addr (i_1p_addr),
      .i_wdata(i_1p_wdata),
      .o_rdata(o_1p_rdata)
  );

  bk_ram_2p #(
      .DEPTH(DEPTH_2P),
      .WIDTH(WIDTH_2P)
  ) u_ram_2p (
      .i_clk    (i_clk),
      .i_a_en   (i_a_en),
      .i_a_we   (i_a_we),
      .i_a_addr (i_a_addr),
      .i_a_wdata(i_a_wdata),
      .o_a_rdata(o_a_rdata),
      .i_b_en   (i_b_en),
      .i_b_we   (i_b_we),
      .i_b_addr (i_b_addr),
      .i_b_wdata(i_b_wdata),
      .o_b_rdata(o_b_rdata)
  );

  bk_skid #(
      .T(skid_word_t)
  ) u_skid (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (i_push),
      .i_data (i_data),
      .o_full (o_full),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_data)
  );

endmodule

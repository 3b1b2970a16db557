// ============================================================================
// bk_dtof_sensor.sv : sensor-die variant, APB4 and AXI4-Stream
// ============================================================================

module bk_dtof_sensor
  import bk_pkg::*;
#(
    parameter int NUM_CH    = 32,
    parameter int MAC_LANES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // TDC ports
    input logic    [NUM_CH-1:0] i_tdc_valid,
    input tstamp_t [NUM_CH-1:0] i_tdc_time,
    input logic                 i_ref_valid,
    input tstamp_t              i_ref_time,

    // laser
    output logic             o_laser_trig,
    output logic [COL_W-1:0] o_column,

    // APB4 configuration
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [REG_ADDR_W-1:0] i_paddr,
    input  logic [          31:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [          31:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // AXI4-Stream point records
    output logic        o_axis_tvalid,
    input  logic        i_axis_tready,
    output logic [63:0] o_axis_tdata,
    output logic        o_axis_tlast,

    output logic o_irq
);

  // register bus
  logic                  reg_req;
  logic                  reg_write;
  logic [REG_ADDR_W-1:0] reg_addr;
  logic [          31:0] reg_wdata;
  logic [           3:0] reg_strb;
  logic [          31:0] reg_rdata;
  logic                  reg_err;

  bk_apb_slave u_apb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_prdata   (o_prdata),
      .o_pready   (o_pready),
      .o_pslverr  (o_pslverr),
      .o_reg_req  (reg_req),
      .o_reg_write(reg_write),
      .o_reg_addr (reg_addr),
      .o_reg_wdata(reg_wdata),
      .o_reg_strb (reg_strb),
      .i_reg_rdata(reg_rdata),
      .i_reg_err  (reg_err)
  );

  bk_dtof_core #(
      .NUM_CH   (NUM_CH),
      .MAC_LANES(MAC_LANES)
  ) u_core (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tdc_valid (i_tdc_valid),
      .i_tdc_time  (i_tdc_time),
      .i_ref_valid (i_ref_valid),
      .i_ref_time  (i_ref_time),
      .o_laser_trig(o_laser_trig),
      .o_column    (o_column),
      .i_reg_req   (reg_req),
      .i_reg_write (reg_write),
      .i_reg_addr  (reg_addr),
      .i_reg_wdata (reg_wdata),
      .i_reg_strb  (reg_strb),
      .o_reg_rdata (reg_rdata),
      .o_reg_err   (reg_err),
      .o_rec_tvalid(o_axis_tvalid),
      .i_rec_tready(i_axis_tready),
      .o_rec_tdata (o_axis_tdata),
      .o_rec_tlast (o_axis_tlast),
      .o_tap_valid (),
      .o_tap_beat  (),
      .o_irq       (o_irq)
  );

  // verilog_format: off
`ifndef SYNTHESIS
  // AXI4-Stream beat held until taken
  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_axis_tvalid && !i_axis_tready |=> o_axis_tvalid && $stable(o_axis_tdata) && $stable(o_axis_tlast));

  // APB4 ready only out of reset
  a_pready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_pready);
`endif
// verilog_format: on

endmodule

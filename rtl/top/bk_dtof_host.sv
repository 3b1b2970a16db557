// ============================================================================
// bk_dtof_host.sv : host-attached variant, AXI4-Lite and AXI4 DMA
// ============================================================================

module bk_dtof_host
  import bk_pkg::*;
  import bk_dma_pkg::*;
#(
    parameter int NUM_CH = 32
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

    // AXI4-Lite registers
    input  logic                  i_axil_awvalid,
    output logic                  o_axil_awready,
    input  logic [REG_ADDR_W-1:0] i_axil_awaddr,
    input  logic [           2:0] i_axil_awprot,
    input  logic                  i_axil_wvalid,
    output logic                  o_axil_wready,
    input  logic [          31:0] i_axil_wdata,
    input  logic [           3:0] i_axil_wstrb,
    output logic                  o_axil_bvalid,
    input  logic                  i_axil_bready,
    output logic [           1:0] o_axil_bresp,
    input  logic                  i_axil_arvalid,
    output logic                  o_axil_arready,
    input  logic [REG_ADDR_W-1:0] i_axil_araddr,
    input  logic [           2:0] i_axil_arprot,
    output logic                  o_axil_rvalid,
    input  logic                  i_axil_rready,
    output logic [          31:0] o_axil_rdata,
    output logic [           1:0] o_axil_rresp,

    // AXI4 manager
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic                  o_axi_awlock,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic                  o_axi_arlock,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,

    output logic o_irq
);

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // register bus
  logic                      reg_req;
  logic                      reg_write;
  logic     [REG_ADDR_W-1:0] reg_addr;
  logic     [          31:0] reg_wdata;
  logic     [           3:0] reg_strb;
  logic     [          31:0] reg_rdata;
  logic                      reg_err;
  logic                      core_req;
  logic     [          31:0] core_rdata;
  logic                      core_err;
  logic                      dma_req;
  logic     [          31:0] dma_rdata;
  logic                      dma_err;

  // core outputs
  logic                      rec_tvalid;
  logic                      rec_tready;
  logic     [          63:0] rec_tdata;
  logic                      rec_tlast;
  logic                      tap_valid;
  rd_beat_t                  tap_beat;
  logic                      core_irq;
  logic                      dma_irq;

  // ==========================================================================
  // Register access
  // ==========================================================================

  bk_axil_slave u_axil (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_awvalid  (i_axil_awvalid),
      .o_awready  (o_axil_awready),
      .i_awaddr   (i_axil_awaddr),
      .i_awprot   (i_axil_awprot),
      .i_wvalid   (i_axil_wvalid),
      .o_wready   (o_axil_wready),
      .i_wdata    (i_axil_wdata),
      .i_wstrb    (i_axil_wstrb),
      .o_bvalid   (o_axil_bvalid),
      .i_bready   (i_axil_bready),
      .o_bresp    (o_axil_bresp),
      .i_arvalid  (i_axil_arvalid),
      .o_arready  (o_axil_arready),
      .i_araddr   (i_axil_araddr),
      .i_arprot   (i_axil_arprot),
      .o_rvalid   (o_axil_rvalid),
      .i_rready   (i_axil_rready),
      .o_rdata    (o_axil_rdata),
      .o_rresp    (o_axil_rresp),
      .o_reg_req  (reg_req),
      .o_reg_write(reg_write),
      .o_reg_addr (reg_addr),
      .o_reg_wdata(reg_wdata),
      .o_reg_strb (reg_strb),
      .i_reg_rdata(reg_rdata),
      .i_reg_err  (reg_err)
  );

  bk_dma_join u_join (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_reg_req   (reg_req),
      .i_reg_write (reg_write),
      .i_reg_page  (reg_addr[11:8]),
      .o_reg_rdata (reg_rdata),
      .o_reg_err   (reg_err),
      .o_core_req  (core_req),
      .i_core_rdata(core_rdata),
      .i_core_err  (core_err),
      .o_dma_req   (dma_req),
      .i_dma_rdata (dma_rdata),
      .i_dma_err   (dma_err),
      .i_core_irq  (core_irq),
      .i_dma_irq   (dma_irq),
      .o_irq       (o_irq)
  );

  // ==========================================================================
  // Core
  // ==========================================================================

  bk_dtof_core #(
      .NUM_CH(NUM_CH)
  ) u_core (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tdc_valid (i_tdc_valid),
      .i_tdc_time  (i_tdc_time),
      .i_ref_valid (i_ref_valid),
      .i_ref_time  (i_ref_time),
      .o_laser_trig(o_laser_trig),
      .o_column    (o_column),
      .i_reg_req   (core_req),
      .i_reg_write (reg_write),
      .i_reg_addr  (reg_addr),
      .i_reg_wdata (reg_wdata),
      .i_reg_strb  (reg_strb),
      .o_reg_rdata (core_rdata),
      .o_reg_err   (core_err),
      .o_rec_tvalid(rec_tvalid),
      .i_rec_tready(rec_tready),
      .o_rec_tdata (rec_tdata),
      .o_rec_tlast (rec_tlast),
      .o_tap_valid (tap_valid),
      .o_tap_beat  (tap_beat),
      .o_irq       (core_irq)
  );

  // ==========================================================================
  // DMA
  // ==========================================================================

  bk_dma #(
      .NUM_CH(NUM_CH)
  ) u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg_req    (dma_req),
      .i_reg_write  (reg_write),
      .i_reg_addr   (reg_addr),
      .i_reg_wdata  (reg_wdata),
      .i_reg_strb   (reg_strb),
      .o_reg_rdata  (dma_rdata),
      .o_reg_err    (dma_err),
      .i_rec_tvalid (rec_tvalid),
      .o_rec_tready (rec_tready),
      .i_rec_tdata  (rec_tdata),
      .i_rec_tlast  (rec_tlast),
      .i_tap_valid  (tap_valid),
      .i_tap_beat   (tap_beat),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awlock (o_axi_awlock),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arlock (o_axi_arlock),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .o_irq        (dma_irq)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_axil_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);
`endif
// verilog_format: on

endmodule

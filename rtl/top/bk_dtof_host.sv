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

  localparam int COUNT_LSB = 48;  // header count field

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // register bus
  logic                                        reg_req;
  logic                                        reg_write;
  logic      [REG_ADDR_W-1:0]                  reg_addr;
  logic      [          31:0]                  reg_wdata;
  logic      [           3:0]                  reg_strb;
  logic      [          31:0]                  reg_rdata;
  logic                                        reg_err;
  logic                                        dma_sel;
  logic      [          31:0]                  core_rdata;
  logic                                        core_err;
  logic      [          31:0]                  dma_rdata;
  logic                                        dma_err;

  // core outputs
  logic                                        rec_tvalid;
  logic                                        rec_tready;
  logic      [          63:0]                  rec_tdata;
  logic                                        rec_tlast;
  logic                                        tap_valid;
  rd_beat_t                                    tap_beat;
  logic                                        core_irq;
  logic                                        dma_irq;

  // ring control and events
  logic      [ NUM_RINGS-1:0]                  run;
  logic      [ NUM_RINGS-1:0]                  halted;
  logic      [ NUM_RINGS-1:0][ RING_IDX_W-1:0] owned;
  logic      [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] ahead;
  logic      [ NUM_RINGS-1:0][  JOB_CNT_W-1:0] claimed;
  logic      [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] desc_addr;
  logic      [    NUM_CH-1:0]                  exp_mask;
  logic      [ NUM_RINGS-1:0]                  busy;
  logic      [ NUM_RINGS-1:0]                  head_adv;
  logic      [ NUM_RINGS-1:0]                  done;
  logic      [ NUM_RINGS-1:0][            1:0] drops;
  logic      [ NUM_RINGS-1:0]                  err;
  err_src_e  [ NUM_RINGS-1:0]                  err_src;
  logic      [ NUM_RINGS-1:0][            1:0] err_resp;
  logic                                        exp_refused;

  // ring sources
  logic      [ NUM_RINGS-1:0]                  src_valid;
  logic      [ NUM_RINGS-1:0][ AXI_DATA_W-1:0] src_data;
  logic      [ NUM_RINGS-1:0]                  src_ready;
  logic      [ NUM_RINGS-1:0][JOB_BEATS_W-1:0] job_beats;
  job_info_t [ NUM_RINGS-1:0]                  job_info;
  logic      [ NUM_RINGS-1:0]                  job_start;
  logic      [ NUM_RINGS-1:0]                  job_waiting;

  // ring port requests
  logic      [ NUM_RINGS-1:0]                  ar_valid;
  logic      [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] ar_addr;
  logic      [ NUM_RINGS-1:0]                  ar_ready;
  logic      [ NUM_RINGS-1:0]                  r_valid;
  logic      [AXI_DATA_W-1:0]                  r_data;
  logic      [           1:0]                  r_resp;
  logic                                        r_last;
  logic      [ NUM_RINGS-1:0]                  aw_valid;
  logic      [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] aw_addr;
  logic      [ NUM_RINGS-1:0][BURST_LEN_W-1:0] aw_len;
  logic      [ NUM_RINGS-1:0]                  aw_ready;
  logic      [ NUM_RINGS-1:0]                  w_valid;
  logic      [ NUM_RINGS-1:0][ AXI_DATA_W-1:0] w_data;
  logic      [ NUM_RINGS-1:0]                  w_last;
  logic      [ NUM_RINGS-1:0]                  w_ready;
  logic      [ NUM_RINGS-1:0]                  b_valid;
  logic      [           1:0]                  b_resp;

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

  // DMA page at 0x300..0x3FF, the core below it
  assign dma_sel   = (reg_addr[11:8] == DMA_PAGE);
  assign reg_rdata = dma_sel ? dma_rdata : core_rdata;
  assign reg_err   = dma_sel ? dma_err : core_err;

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
      .i_reg_req   (reg_req & ~dma_sel),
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
  // DMA registers
  // ==========================================================================

  bk_dma_regs #(
      .NUM_CH(NUM_CH)
  ) u_dma_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_reg_req    (reg_req & dma_sel),
      .i_reg_write  (reg_write),
      .i_reg_addr   (reg_addr),
      .i_reg_wdata  (reg_wdata),
      .i_reg_strb   (reg_strb),
      .o_reg_rdata  (dma_rdata),
      .o_reg_err    (dma_err),
      .o_irq        (dma_irq),
      .o_run        (run),
      .o_halted     (halted),
      .o_owned      (owned),
      .i_ahead      (ahead),
      .i_claimed    (claimed),
      .o_desc_addr  (desc_addr),
      .o_exp_mask   (exp_mask),
      .i_busy       (busy),
      .i_head_adv   (head_adv),
      .i_done       (done),
      .i_drops      (drops),
      .i_err        (err),
      .i_err_src    (err_src),
      .i_err_resp   (err_resp),
      .i_exp_refused(exp_refused)
  );

  assign o_irq                 = core_irq | dma_irq;

  // ==========================================================================
  // Ring sources
  // ==========================================================================

  // record ring, straight from the core's record buffer
  assign src_valid[RING_REC]   = rec_tvalid;
  assign src_data[RING_REC]    = rec_tdata;
  assign rec_tready            = src_ready[RING_REC];
  assign job_beats[RING_REC]   = JOB_BEATS_W'(rec_tdata[COUNT_LSB+:8]) + 1'b1;

  // The core releases a column only when it is whole, so no second column is
  // known before the first has left the stream.
  assign job_waiting[RING_REC] = 1'b0;

  always_comb begin
    job_info[RING_REC]     = '0;
    job_info[RING_REC].col = rec_tdata[61:56];
    job_info[RING_REC].seq = rec_tdata[47:32];
  end

  // export ring
  bk_export #(
      .NUM_CH(NUM_CH)
  ) u_export (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tap_valid  (tap_valid),
      .i_tap_beat   (tap_beat),
      .i_mask       (exp_mask),
      .i_run        (run[RING_EXP]),
      .i_halted     (halted[RING_EXP]),
      .i_owned      (owned[RING_EXP]),
      .o_refused    (exp_refused),
      .o_src_valid  (src_valid[RING_EXP]),
      .o_src_data   (src_data[RING_EXP]),
      .i_src_ready  (src_ready[RING_EXP]),
      .o_job_info   (job_info[RING_EXP]),
      .o_job_waiting(job_waiting[RING_EXP]),
      .i_job_start  (job_start[RING_EXP]),
      .i_claimed    (claimed[RING_EXP])
  );

  assign job_beats[RING_EXP] = JOB_BEATS_W'(EXP_BEATS);

  // ==========================================================================
  // Ring engines
  // ==========================================================================

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    bk_dma_ring #(
        .KIND(1'(r))
    ) u_ring (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_src_valid  (src_valid[r]),
        .i_src_data   (src_data[r]),
        .o_src_ready  (src_ready[r]),
        .i_job_beats  (job_beats[r]),
        .i_job_info   (job_info[r]),
        .i_job_waiting(job_waiting[r]),
        .o_job_start  (job_start[r]),
        .i_run        (run[r]),
        .i_halted     (halted[r]),
        .i_owned      (owned[r]),
        .i_desc_addr  (desc_addr[r]),
        .o_ahead      (ahead[r]),
        .o_claimed    (claimed[r]),
        .o_busy       (busy[r]),
        .o_head_adv   (head_adv[r]),
        .o_done       (done[r]),
        .o_drops      (drops[r]),
        .o_err        (err[r]),
        .o_err_src    (err_src[r]),
        .o_err_resp   (err_resp[r]),
        .o_ar_valid   (ar_valid[r]),
        .o_ar_addr    (ar_addr[r]),
        .i_ar_ready   (ar_ready[r]),
        .i_r_valid    (r_valid[r]),
        .i_r_data     (r_data),
        .i_r_resp     (r_resp),
        .i_r_last     (r_last),
        .o_aw_valid   (aw_valid[r]),
        .o_aw_addr    (aw_addr[r]),
        .o_aw_len     (aw_len[r]),
        .i_aw_ready   (aw_ready[r]),
        .o_w_valid    (w_valid[r]),
        .o_w_data     (w_data[r]),
        .o_w_last     (w_last[r]),
        .i_w_ready    (w_ready[r]),
        .i_b_valid    (b_valid[r]),
        .i_b_resp     (b_resp)
    );
  end

  // ==========================================================================
  // AXI4 manager port
  // ==========================================================================

  bk_dma_axi u_axi (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ar_valid(ar_valid),
      .i_ar_addr (ar_addr),
      .o_ar_ready(ar_ready),
      .o_r_valid (r_valid),
      .o_r_data  (r_data),
      .o_r_resp  (r_resp),
      .o_r_last  (r_last),
      .i_aw_valid(aw_valid),
      .i_aw_addr (aw_addr),
      .i_aw_len  (aw_len),
      .o_aw_ready(aw_ready),
      .i_w_valid (w_valid),
      .i_w_data  (w_data),
      .i_w_last  (w_last),
      .o_w_ready (w_ready),
      .o_b_valid (b_valid),
      .o_b_resp  (b_resp),
      .o_awid    (o_axi_awid),
      .o_awaddr  (o_axi_awaddr),
      .o_awlen   (o_axi_awlen),
      .o_awsize  (o_axi_awsize),
      .o_awburst (o_axi_awburst),
      .o_awlock  (o_axi_awlock),
      .o_awcache (o_axi_awcache),
      .o_awprot  (o_axi_awprot),
      .o_awvalid (o_axi_awvalid),
      .i_awready (i_axi_awready),
      .o_wdata   (o_axi_wdata),
      .o_wstrb   (o_axi_wstrb),
      .o_wlast   (o_axi_wlast),
      .o_wvalid  (o_axi_wvalid),
      .i_wready  (i_axi_wready),
      .i_bid     (i_axi_bid),
      .i_bresp   (i_axi_bresp),
      .i_bvalid  (i_axi_bvalid),
      .o_bready  (o_axi_bready),
      .o_arid    (o_axi_arid),
      .o_araddr  (o_axi_araddr),
      .o_arlen   (o_axi_arlen),
      .o_arsize  (o_axi_arsize),
      .o_arburst (o_axi_arburst),
      .o_arlock  (o_axi_arlock),
      .o_arcache (o_axi_arcache),
      .o_arprot  (o_axi_arprot),
      .o_arvalid (o_axi_arvalid),
      .i_arready (i_axi_arready),
      .i_rid     (i_axi_rid),
      .i_rdata   (i_axi_rdata),
      .i_rresp   (i_axi_rresp),
      .i_rlast   (i_axi_rlast),
      .i_rvalid  (i_axi_rvalid),
      .o_rready  (o_axi_rready)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // the header count agrees with the last beat of the column
  logic [7:0] rec_beat_r;
  logic [7:0] rec_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_beat_r <= '0;
    end else if (rec_tvalid && rec_tready) begin
      rec_beat_r <= rec_tlast ? '0 : rec_beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_tvalid && rec_tready && rec_beat_r == '0) begin
      rec_count_r <= rec_tdata[COUNT_LSB+:8];
    end
  end

  a_rec_last_matches_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rec_tvalid && rec_tready && rec_tlast |->
      (rec_beat_r == '0 ? rec_tdata[COUNT_LSB+:8] : rec_count_r) == rec_beat_r);

  a_axil_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axil_awready && !o_axil_wready && !o_axil_arready);

  a_axi_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_arvalid);
`endif
// verilog_format: on

endmodule

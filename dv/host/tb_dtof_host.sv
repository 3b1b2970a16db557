// ============================================================================
// tb_dtof_host.sv : host-attached testbench with player and bus checks
// ============================================================================

// The core taps follow the sensor testbench; the instance path of the core
// inside the host top level can be overridden from the build.
`ifndef BK_HOST_CORE
`define BK_HOST_CORE u_dut.u_core
`endif

module tb_dtof_host
  import bk_pkg::*;
#(
    parameter int NUM_CH = 8
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int NUM_LANES = NUM_CH + 1;  // lane NUM_CH is the reference
  localparam int PLAY_DEPTH = 32;
  localparam int PLAY_CNT_W = 6;
  localparam int ENTRY_W = 32;  // offset cycles 31:16, timestamp 15:0
  localparam int RESET_CYCLES = 16;
  localparam int ADDR_W = 12;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic rst_n_prev;
  logic reset_request;  // deposited by cocotb, held high for the reset length
  logic [4:0] reset_count_r;

  initial begin
    clk = 1'b0;
    forever #7.8125 clk = ~clk;
  end

  initial begin
    reset_request = 1'b0;
    reset_count_r = '0;
    rst_n         = 1'b0;
    rst_n_prev    = 1'b0;
  end

  // power-on reset, then follow the request
  always @(posedge clk) begin
    rst_n_prev <= rst_n;
    if (reset_count_r != RESET_CYCLES[4:0]) begin
      reset_count_r <= reset_count_r + 5'd1;
      rst_n         <= 1'b0;
    end else begin
      rst_n <= !reset_request;
    end
  end

  logic first_cycle;
  assign first_cycle = rst_n && !rst_n_prev;

  // free-running, so monitor cycle numbers survive a reset
  logic [31:0] cycle_count_r;
  initial cycle_count_r = '0;
  always @(posedge clk) cycle_count_r <= cycle_count_r + 32'd1;

  // ==========================================================================
  // AXI4-Lite: master agent or direct drive
  // ==========================================================================

  // agent side
  logic              axil_awvalid;
  logic              axil_awready;
  logic [ADDR_W-1:0] axil_awaddr;
  logic [       2:0] axil_awprot;
  logic              axil_wvalid;
  logic              axil_wready;
  logic [      31:0] axil_wdata;
  logic [       3:0] axil_wstrb;
  logic              axil_bvalid;
  logic              axil_bready;
  logic [       1:0] axil_bresp;
  logic              axil_arvalid;
  logic              axil_arready;
  logic [ADDR_W-1:0] axil_araddr;
  logic [       2:0] axil_arprot;
  logic              axil_rvalid;
  logic              axil_rready;
  logic [      31:0] axil_rdata;
  logic [       1:0] axil_rresp;

  // direct drive, cycle-exact cases
  logic              drv_select;
  logic              drv_awvalid;
  logic [ADDR_W-1:0] drv_awaddr;
  logic              drv_wvalid;
  logic [      31:0] drv_wdata;
  logic [       3:0] drv_wstrb;
  logic              drv_bready;
  logic              drv_arvalid;
  logic [ADDR_W-1:0] drv_araddr;
  logic              drv_rready;

  // first-cycle probe, a read and a write presented as reset ends
  logic              probe_arm;
  logic [ADDR_W-1:0] probe_araddr;
  logic [ADDR_W-1:0] probe_awaddr;
  logic [      31:0] probe_wdata;
  logic              probe_ar_pend_r;
  logic              probe_aw_pend_r;
  logic              probe_w_pend_r;
  logic              probe_ar_first_r;
  logic              probe_aw_first_r;
  logic              probe_w_first_r;
  logic              probe_r_done_r;
  logic              probe_b_done_r;
  logic [      31:0] probe_rdata_r;
  logic [       1:0] probe_rresp_r;
  logic [       1:0] probe_bresp_r;

  initial begin
    drv_select   = 1'b0;
    drv_awvalid  = 1'b0;
    drv_awaddr   = '0;
    drv_wvalid   = 1'b0;
    drv_wdata    = '0;
    drv_wstrb    = '0;
    drv_bready   = 1'b1;
    drv_arvalid  = 1'b0;
    drv_araddr   = '0;
    drv_rready   = 1'b1;
    probe_arm    = 1'b0;
    probe_araddr = '0;
    probe_awaddr = '0;
    probe_wdata  = '0;
  end

  // dut side
  logic              dut_awvalid;
  logic              dut_awready;
  logic [ADDR_W-1:0] dut_awaddr;
  logic              dut_wvalid;
  logic              dut_wready;
  logic [      31:0] dut_wdata;
  logic [       3:0] dut_wstrb;
  logic              dut_bvalid;
  logic              dut_bready;
  logic [       1:0] dut_bresp;
  logic              dut_arvalid;
  logic              dut_arready;
  logic [ADDR_W-1:0] dut_araddr;
  logic              dut_rvalid;
  logic              dut_rready;
  logic [      31:0] dut_rdata;
  logic [       1:0] dut_rresp;

  logic              probe_ar_valid;
  logic              probe_aw_valid;
  logic              probe_w_valid;

  assign probe_ar_valid = probe_arm && (first_cycle || probe_ar_pend_r);
  assign probe_aw_valid = probe_arm && (first_cycle || probe_aw_pend_r);
  assign probe_w_valid  = probe_arm && (first_cycle || probe_w_pend_r);

  always_comb begin
    if (probe_arm) begin
      dut_awvalid = probe_aw_valid;
      dut_awaddr  = probe_awaddr;
      dut_wvalid  = probe_w_valid;
      dut_wdata   = probe_wdata;
      dut_wstrb   = 4'hF;
      dut_bready  = 1'b1;
      dut_arvalid = probe_ar_valid;
      dut_araddr  = probe_araddr;
      dut_rready  = 1'b1;
    end else if (drv_select) begin
      dut_awvalid = drv_awvalid;
      dut_awaddr  = drv_awaddr;
      dut_wvalid  = drv_wvalid;
      dut_wdata   = drv_wdata;
      dut_wstrb   = drv_wstrb;
      dut_bready  = drv_bready;
      dut_arvalid = drv_arvalid;
      dut_araddr  = drv_araddr;
      dut_rready  = drv_rready;
    end else begin
      dut_awvalid = axil_awvalid;
      dut_awaddr  = axil_awaddr;
      dut_wvalid  = axil_wvalid;
      dut_wdata   = axil_wdata;
      dut_wstrb   = axil_wstrb;
      dut_bready  = axil_bready;
      dut_arvalid = axil_arvalid;
      dut_araddr  = axil_araddr;
      dut_rready  = axil_rready;
    end
  end

  // The cocotb agents read signals after the clock edge has been evaluated,
  // so they are shown the values from before the edge through these flops.
  // The agent sees the handshakes only while it owns the bus.
  logic agent_owns;
  assign agent_owns = !probe_arm && !drv_select;

  always @(posedge clk) begin
    axil_awready <= agent_owns && dut_awready;
    axil_wready  <= agent_owns && dut_wready;
    axil_bvalid  <= agent_owns && dut_bvalid;
    axil_bresp   <= dut_bresp;
    axil_arready <= agent_owns && dut_arready;
    axil_rvalid  <= agent_owns && dut_rvalid;
    axil_rdata   <= dut_rdata;
    axil_rresp   <= dut_rresp;
  end

  // probe progress
  // A poll read answered between the arm and the reset must not count as the
  // probe's own, so the probe starts clean once reset is asserted.
  always @(posedge clk) begin
    if (!probe_arm || !rst_n) begin
      probe_ar_pend_r  <= 1'b0;
      probe_aw_pend_r  <= 1'b0;
      probe_w_pend_r   <= 1'b0;
      probe_ar_first_r <= 1'b0;
      probe_aw_first_r <= 1'b0;
      probe_w_first_r  <= 1'b0;
      probe_r_done_r   <= 1'b0;
      probe_b_done_r   <= 1'b0;
      probe_rdata_r    <= '0;
      probe_rresp_r    <= '0;
      probe_bresp_r    <= '0;
    end else if (rst_n) begin
      if (first_cycle) begin
        probe_ar_pend_r  <= !dut_arready;
        probe_aw_pend_r  <= !dut_awready;
        probe_w_pend_r   <= !dut_wready;
        probe_ar_first_r <= dut_arready;
        probe_aw_first_r <= dut_awready;
        probe_w_first_r  <= dut_wready;
      end else begin
        if (dut_arready) probe_ar_pend_r <= 1'b0;
        if (dut_awready) probe_aw_pend_r <= 1'b0;
        if (dut_wready) probe_w_pend_r <= 1'b0;
      end
      if (dut_rvalid && !probe_r_done_r) begin
        probe_r_done_r <= 1'b1;
        probe_rdata_r  <= dut_rdata;
        probe_rresp_r  <= dut_rresp;
      end
      if (dut_bvalid && !probe_b_done_r) begin
        probe_b_done_r <= 1'b1;
        probe_bresp_r  <= dut_bresp;
      end
    end
  end

  // ==========================================================================
  // AXI4 manager port, host memory in cocotb
  // ==========================================================================

  logic        axi_awid;
  logic [31:0] axi_awaddr;
  logic [ 7:0] axi_awlen;
  logic [ 2:0] axi_awsize;
  logic [ 1:0] axi_awburst;
  logic        axi_awlock;
  logic [ 3:0] axi_awcache;
  logic [ 2:0] axi_awprot;
  logic        axi_awvalid;
  logic        axi_awready;
  logic [63:0] axi_wdata;
  logic [ 7:0] axi_wstrb;
  logic        axi_wlast;
  logic        axi_wvalid;
  logic        axi_wready;
  logic        axi_bid;
  logic [ 1:0] axi_bresp;
  logic        axi_bvalid;
  logic        axi_bready;
  logic        axi_arid;
  logic [31:0] axi_araddr;
  logic [ 7:0] axi_arlen;
  logic [ 2:0] axi_arsize;
  logic [ 1:0] axi_arburst;
  logic        axi_arlock;
  logic [ 3:0] axi_arcache;
  logic [ 2:0] axi_arprot;
  logic        axi_arvalid;
  logic        axi_arready;
  logic        axi_rid;
  logic [63:0] axi_rdata;
  logic [ 1:0] axi_rresp;
  logic        axi_rlast;
  logic        axi_rvalid;
  logic        axi_rready;
  logic        mst_awid;
  logic [31:0] mst_awaddr;
  logic [ 7:0] mst_awlen;
  logic [ 2:0] mst_awsize;
  logic [ 1:0] mst_awburst;
  logic        mst_awlock;
  logic [ 3:0] mst_awcache;
  logic [ 2:0] mst_awprot;
  logic        mst_awvalid;
  logic [63:0] mst_wdata;
  logic [ 7:0] mst_wstrb;
  logic        mst_wlast;
  logic        mst_wvalid;
  logic        mst_bready;
  logic        mst_arid;
  logic [31:0] mst_araddr;
  logic [ 7:0] mst_arlen;
  logic [ 2:0] mst_arsize;
  logic [ 1:0] mst_arburst;
  logic        mst_arlock;
  logic [ 3:0] mst_arcache;
  logic [ 2:0] mst_arprot;
  logic        mst_arvalid;
  logic        mst_rready;

  // read data and write responses after the delay line
  logic        lat_rvalid;
  logic        lat_rid;
  logic [63:0] lat_rdata;
  logic [ 1:0] lat_rresp;
  logic        lat_rlast;
  logic        lat_bvalid;
  logic        lat_bid;
  logic [ 1:0] lat_bresp;

  // deposited by cocotb before traffic starts, 0 leaves the memory undelayed
  logic [15:0] read_latency;
  logic [15:0] write_latency;
  logic [15:0] lat_pending;
  logic        lat_overflow;

  initial begin
    read_latency  = '0;
    write_latency = '0;
  end

  bk_axi_delay #(
      .DATA_W(64),
      .ID_W  (1)
  ) u_delay (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cycle        (cycle_count_r),
      .i_read_latency (read_latency),
      .i_write_latency(write_latency),
      .i_ar_fire      (mst_arvalid && axi_arready),
      .i_wlast_fire   (mst_wvalid && mst_wlast && axi_wready),
      .i_sub_rvalid   (axi_rvalid),
      .i_sub_rtake    (axi_rvalid && mst_rready),
      .i_sub_rid      (axi_rid),
      .i_sub_rdata    (axi_rdata),
      .i_sub_rresp    (axi_rresp),
      .i_sub_rlast    (axi_rlast),
      .i_sub_bvalid   (axi_bvalid),
      .i_sub_btake    (axi_bvalid && mst_bready),
      .i_sub_bid      (axi_bid),
      .i_sub_bresp    (axi_bresp),
      .o_rvalid       (lat_rvalid),
      .i_rready       (mst_rready),
      .o_rid          (lat_rid),
      .o_rdata        (lat_rdata),
      .o_rresp        (lat_rresp),
      .o_rlast        (lat_rlast),
      .o_bvalid       (lat_bvalid),
      .i_bready       (mst_bready),
      .o_bid          (lat_bid),
      .o_bresp        (lat_bresp),
      .o_overflow     (lat_overflow),
      .o_pending      (lat_pending)
  );

  // memory agent view of the manager outputs, as for the register agent
  always @(posedge clk) begin
    axi_awid <= mst_awid;
    axi_awaddr <= mst_awaddr;
    axi_awlen <= mst_awlen;
    axi_awsize <= mst_awsize;
    axi_awburst <= mst_awburst;
    axi_awlock <= mst_awlock;
    axi_awcache <= mst_awcache;
    axi_awprot <= mst_awprot;
    axi_awvalid <= mst_awvalid;
    axi_wdata <= mst_wdata;
    axi_wstrb <= mst_wstrb;
    axi_wlast <= mst_wlast;
    axi_wvalid <= mst_wvalid;
    axi_bready <= mst_bready;
    axi_arid <= mst_arid;
    axi_araddr <= mst_araddr;
    axi_arlen <= mst_arlen;
    axi_arsize <= mst_arsize;
    axi_arburst <= mst_arburst;
    axi_arlock <= mst_arlock;
    axi_arcache <= mst_arcache;
    axi_arprot <= mst_arprot;
    axi_arvalid <= mst_arvalid;
    axi_rready <= mst_rready;
  end

  // ==========================================================================
  // TDC event player
  // ==========================================================================

  // Shot lists are written by cocotb into stim_* while the previous list
  // plays. Every trigger copies them into play_*; an entry with offset 0 is
  // driven in the trigger cycle itself, straight from stim_*.
  logic [NUM_LANES-1:0][PLAY_DEPTH-1:0][ENTRY_W-1:0] stim_events;
  logic [NUM_LANES-1:0][PLAY_CNT_W-1:0]              stim_count;
  logic [NUM_LANES-1:0]                              force_valid;
  logic [NUM_LANES-1:0][      TS_W-1:0]              force_time;

  logic [NUM_LANES-1:0][PLAY_DEPTH-1:0][ENTRY_W-1:0] play_events_r;
  logic [NUM_LANES-1:0][PLAY_CNT_W-1:0]              play_count_r;
  logic [NUM_LANES-1:0][PLAY_CNT_W-1:0]              play_head_r;
  logic [         15:0]                              play_cycle_r;

  logic [NUM_LANES-1:0]                              lane_valid;
  logic [NUM_LANES-1:0][      TS_W-1:0]              lane_time;
  logic [NUM_LANES-1:0]                              lane_from_stim;

  logic                                              laser_trig;
  logic [    COL_W-1:0]                              column;
  logic                                              irq;

  initial begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      stim_events[lane] = '0;
    end
    stim_count  = '0;
    force_valid = '0;
    force_time  = '0;
  end

  // lane drive
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [ENTRY_W-1:0] head;
      head                 = '0;
      lane_valid[lane]     = 1'b0;
      lane_time[lane]      = '0;
      lane_from_stim[lane] = 1'b0;
      if (laser_trig) begin
        head = stim_events[lane][0];
        if (stim_count[lane] != '0 && head[31:16] == 16'd0) begin
          lane_valid[lane]     = 1'b1;
          lane_time[lane]      = head[15:0];
          lane_from_stim[lane] = 1'b1;
        end
      end else if (play_head_r[lane] < play_count_r[lane]) begin
        head = play_events_r[lane][play_head_r[lane]];
        if (head[31:16] == play_cycle_r) begin
          lane_valid[lane] = 1'b1;
          lane_time[lane]  = head[15:0];
        end
      end
      if (force_valid[lane]) begin
        lane_valid[lane] = 1'b1;
        lane_time[lane]  = force_time[lane];
      end
    end
  end

  // list swap and advance
  always @(posedge clk) begin
    if (!rst_n) begin
      play_count_r <= '0;
      play_head_r  <= '0;
      play_cycle_r <= '0;
    end else if (laser_trig) begin
      play_events_r <= stim_events;
      play_count_r  <= stim_count;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        play_head_r[lane] <= lane_from_stim[lane] ? PLAY_CNT_W'(1) : '0;
      end
      play_cycle_r <= 16'd1;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_valid[lane] && !force_valid[lane]) begin
          play_head_r[lane] <= play_head_r[lane] + PLAY_CNT_W'(1);
        end
      end
      if (play_cycle_r != 16'hFFFF) begin
        play_cycle_r <= play_cycle_r + 16'd1;
      end
    end
  end

  // port mapping
  logic [     NUM_CH-1:0] tdc_valid;
  logic [TS_W*NUM_CH-1:0] tdc_time;
  logic                   ref_valid;
  logic [       TS_W-1:0] ref_time;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tdc_valid[ch]           = lane_valid[ch];
      tdc_time[TS_W*ch+:TS_W] = lane_time[ch];
    end
    ref_valid = lane_valid[NUM_CH];
    ref_time  = lane_time[NUM_CH];
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  bk_dtof_host #(
      .NUM_CH(NUM_CH)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_tdc_valid   (tdc_valid),
      .i_tdc_time    (tdc_time),
      .i_ref_valid   (ref_valid),
      .i_ref_time    (ref_time),
      .o_laser_trig  (laser_trig),
      .o_column      (column),
      .i_axil_awvalid(dut_awvalid),
      .o_axil_awready(dut_awready),
      .i_axil_awaddr (dut_awaddr),
      .i_axil_awprot (3'b000),
      .i_axil_wvalid (dut_wvalid),
      .o_axil_wready (dut_wready),
      .i_axil_wdata  (dut_wdata),
      .i_axil_wstrb  (dut_wstrb),
      .o_axil_bvalid (dut_bvalid),
      .i_axil_bready (dut_bready),
      .o_axil_bresp  (dut_bresp),
      .i_axil_arvalid(dut_arvalid),
      .o_axil_arready(dut_arready),
      .i_axil_araddr (dut_araddr),
      .i_axil_arprot (3'b000),
      .o_axil_rvalid (dut_rvalid),
      .i_axil_rready (dut_rready),
      .o_axil_rdata  (dut_rdata),
      .o_axil_rresp  (dut_rresp),
      .o_axi_awid    (mst_awid),
      .o_axi_awaddr  (mst_awaddr),
      .o_axi_awlen   (mst_awlen),
      .o_axi_awsize  (mst_awsize),
      .o_axi_awburst (mst_awburst),
      .o_axi_awlock  (mst_awlock),
      .o_axi_awcache (mst_awcache),
      .o_axi_awprot  (mst_awprot),
      .o_axi_awvalid (mst_awvalid),
      .i_axi_awready (axi_awready),
      .o_axi_wdata   (mst_wdata),
      .o_axi_wstrb   (mst_wstrb),
      .o_axi_wlast   (mst_wlast),
      .o_axi_wvalid  (mst_wvalid),
      .i_axi_wready  (axi_wready),
      .i_axi_bid     (lat_bid),
      .i_axi_bresp   (lat_bresp),
      .i_axi_bvalid  (lat_bvalid),
      .o_axi_bready  (mst_bready),
      .o_axi_arid    (mst_arid),
      .o_axi_araddr  (mst_araddr),
      .o_axi_arlen   (mst_arlen),
      .o_axi_arsize  (mst_arsize),
      .o_axi_arburst (mst_arburst),
      .o_axi_arlock  (mst_arlock),
      .o_axi_arcache (mst_arcache),
      .o_axi_arprot  (mst_arprot),
      .o_axi_arvalid (mst_arvalid),
      .i_axi_arready (axi_arready),
      .i_axi_rid     (lat_rid),
      .i_axi_rdata   (lat_rdata),
      .i_axi_rresp   (lat_rresp),
      .i_axi_rlast   (lat_rlast),
      .i_axi_rvalid  (lat_rvalid),
      .o_axi_rready  (mst_rready),
      .o_irq         (irq)
  );

  // ==========================================================================
  // Monitor taps
  // ==========================================================================

  // The sensor scoreboard is reused, so the APB write tap is tied off; the
  // Python side reports its own register writes.
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;

  assign apb_psel    = 1'b0;
  assign apb_penable = 1'b0;
  assign apb_pwrite  = 1'b0;
  assign apb_paddr   = '0;
  assign apb_pwdata  = '0;
  assign apb_pstrb   = '0;

  // sequencer
  logic      mon_seq_shot_start;
  shot_t     mon_seq_shot;
  logic      mon_col_done;
  col_info_t mon_col_info;
  logic      mon_col_boundary;

  assign mon_seq_shot_start = `BK_HOST_CORE.u_seq.o_shot_start;
  assign mon_seq_shot       = `BK_HOST_CORE.u_seq.o_shot;
  assign mon_col_done       = `BK_HOST_CORE.u_seq.o_col_done;
  assign mon_col_info       = `BK_HOST_CORE.u_seq.o_col_info;
  assign mon_col_boundary   = `BK_HOST_CORE.u_seq.o_col_boundary;

  // ingress
  logic                mon_ing_shot_start;
  shot_t               mon_ing_shot;
  logic   [NUM_CH-1:0] mon_offer_valid;
  offer_t [NUM_CH-1:0] mon_offer;

  assign mon_ing_shot_start = `BK_HOST_CORE.u_ingress.o_shot_start;
  assign mon_ing_shot       = `BK_HOST_CORE.u_ingress.o_shot;
  assign mon_offer_valid    = `BK_HOST_CORE.u_ingress.o_offer_valid;
  assign mon_offer          = `BK_HOST_CORE.u_ingress.o_offer;

  // admission, one pair of streams per engine
  logic  [1:0] mon_upd_valid;
  hupd_t [1:0] mon_upd;
  logic  [1:0] mon_tr_valid;
  hupd_t [1:0] mon_tr;

  assign mon_upd_valid[0] = `BK_HOST_CORE.g_engine[0].u_admit.o_upd_valid;
  assign mon_upd[0]       = `BK_HOST_CORE.g_engine[0].u_admit.o_upd;
  assign mon_tr_valid[0]  = `BK_HOST_CORE.g_engine[0].u_admit.o_tr_valid;
  assign mon_tr[0]        = `BK_HOST_CORE.g_engine[0].u_admit.o_tr;
  assign mon_upd_valid[1] = `BK_HOST_CORE.g_engine[1].u_admit.o_upd_valid;
  assign mon_upd[1]       = `BK_HOST_CORE.g_engine[1].u_admit.o_upd;
  assign mon_tr_valid[1]  = `BK_HOST_CORE.g_engine[1].u_admit.o_tr_valid;
  assign mon_tr[1]        = `BK_HOST_CORE.g_engine[1].u_admit.o_tr;

  // bank read stream
  logic     mon_rd_fire;
  rd_beat_t mon_rd_beat;

  assign mon_rd_fire = `BK_HOST_CORE.u_dsp.o_valid && `BK_HOST_CORE.u_dsp.i_ready;
  assign mon_rd_beat = `BK_HOST_CORE.u_dsp.o_beat;

  // peak detector records
  logic        mon_rec_valid;
  logic [ 1:0] mon_rec_kind;
  logic [63:0] mon_rec_data;

  assign mon_rec_valid = `BK_HOST_CORE.u_range.o_rec_valid;
  assign mon_rec_kind  = `BK_HOST_CORE.u_range.o_rec_kind;
  assign mon_rec_data  = `BK_HOST_CORE.u_range.o_rec_data;

  // zoom plans at the peak detector and at ingress
  localparam int CH_IDX_W = $clog2(NUM_CH);

  pk_item_t                          mon_pk_item;
  zplan_t   [       1:0][NUM_CH-1:0] mon_pk_plans;
  zplan_t   [       1:0][NUM_CH-1:0] mon_ing_plans;
  logic                              mon_plan_valid;
  job_t                              mon_plan_job;
  zplan_t                            mon_plan;
  zplan_t   [NUM_CH-1:0]             mon_zoom_plans;

  assign mon_pk_item = `BK_HOST_CORE.u_peak.o_item;
  assign mon_pk_plans = `BK_HOST_CORE.u_peak.o_plan;
  assign mon_ing_plans = `BK_HOST_CORE.u_ingress.i_plan;
  assign mon_plan_job = mon_pk_item.job;
  assign mon_zoom_plans = mon_ing_plans[mon_seq_shot.bank];

  // A coarse job writes its plan before its first item, so the plan is read
  // with the job end item, which every job sends, dropped or not.
  assign mon_plan_valid = `BK_HOST_CORE.u_peak.o_item_valid && `BK_HOST_CORE.u_peak.i_item_ready
                        && mon_pk_item.kind == ITEM_JOB_END && mon_plan_job.kind == JOB_COARSE;
  assign mon_plan = mon_pk_plans[mon_plan_job.bank][mon_plan_job.ch[CH_IDX_W-1:0]];

  // record stream into the DMA: header beats presented, last beats taken, END records
  logic        mon_stream_head;
  logic        mon_head_waiting_r;
  logic [15:0] mon_head_count_r;
  logic [31:0] mon_head_cycle_r;
  logic [63:0] mon_head_data_r;
  logic [31:0] mon_last_cycle_r;
  logic        mon_end_toggle_r;
  logic [31:0] mon_end_cycle_r;

  assign mon_stream_head = `BK_HOST_CORE.o_rec_tvalid
                         && `BK_HOST_CORE.o_rec_tdata[63:62] == 2'b10;

  initial begin
    mon_head_waiting_r = 1'b0;
    mon_head_count_r   = '0;
    mon_head_cycle_r   = '0;
    mon_head_data_r    = '0;
    mon_last_cycle_r   = '0;
    mon_end_toggle_r   = 1'b0;
    mon_end_cycle_r    = '0;
  end

  always @(posedge clk) begin
    mon_head_waiting_r <= mon_stream_head && !`BK_HOST_CORE.i_rec_tready;
    if (mon_stream_head && !mon_head_waiting_r) begin
      mon_head_count_r <= mon_head_count_r + 16'd1;
      mon_head_cycle_r <= cycle_count_r;
      mon_head_data_r  <= `BK_HOST_CORE.o_rec_tdata;
    end
    if (`BK_HOST_CORE.o_rec_tvalid && `BK_HOST_CORE.i_rec_tready
        && `BK_HOST_CORE.o_rec_tlast) begin
      mon_last_cycle_r <= cycle_count_r;
    end
    if (mon_rec_valid && mon_rec_kind == 2'd2) begin
      mon_end_toggle_r <= !mon_end_toggle_r;
      mon_end_cycle_r  <= cycle_count_r;
    end
  end

  // ==========================================================================
  // Monitor log
  // ==========================================================================

  // The busy taps are written here once per cycle and read by Python in
  // batches, in the layout of the sensor-die testbench. Python owns the read
  // pointer and is woken when the ring is nearly full.
  localparam int LOG_DEPTH = 64;
  localparam int LOG_ADDR_W = 6;
  localparam int LOG_PTR_W = 16;
  localparam int LOG_DRAIN = LOG_DEPTH - 8;
  localparam int LOG_W = NUM_CH * $bits(offer_t) + NUM_CH + 4 * $bits(hupd_t) + 4
                       + $bits(rd_beat_t) + 1 + 32;

  logic [    LOG_W-1:0] mon_log       [LOG_DEPTH];
  logic [    LOG_W-1:0] log_entry;
  logic                 log_push;
  logic [LOG_PTR_W-1:0] log_level;
  logic [LOG_PTR_W-1:0] mon_log_wr_r;
  logic [LOG_PTR_W-1:0] mon_log_rd;  // deposited by cocotb after each read
  logic                 mon_log_lost_r;

  assign log_entry = {
    mon_offer,
    mon_offer_valid,
    mon_tr,
    mon_tr_valid,
    mon_upd,
    mon_upd_valid,
    mon_rd_beat,
    mon_rd_fire,
    cycle_count_r
  };
  assign log_push = rst_n && ((|mon_offer_valid) || (|mon_upd_valid) || (|mon_tr_valid)
                             || mon_rd_fire);
  assign log_level = mon_log_wr_r - mon_log_rd;

  initial begin
    mon_log_wr_r   = '0;
    mon_log_rd     = '0;
    mon_log_lost_r = 1'b0;
  end

  always @(posedge clk) begin
    if (log_push) begin
      if (log_level == LOG_PTR_W'(LOG_DEPTH)) begin
        mon_log_lost_r <= 1'b1;
      end else begin
        mon_log[mon_log_wr_r[LOG_ADDR_W-1:0]] <= log_entry;
        mon_log_wr_r                          <= mon_log_wr_r + LOG_PTR_W'(1);
      end
    end
  end

  // rare taps in one word, bit 0 first; no APB writes or stream port here
  logic [8:0] mon_events;

  assign mon_events = {
    mon_plan_valid,
    1'b0,
    mon_rec_valid,
    mon_col_done,
    mon_seq_shot_start,
    laser_trig,
    1'b0,
    mon_col_boundary,
    !rst_n
  };

  // wakes the Python monitor for a rare tap or a nearly full log
  logic mon_active;

  assign mon_active = (|mon_events) || (log_level >= LOG_PTR_W'(LOG_DRAIN)) || mon_log_lost_r;

  // ==========================================================================
  // Bus rule checks
  // ==========================================================================

  // Each rule sets its own sticky bit and keeps the cycle of its first
  // failure, so a test reports every broken rule instead of stopping at one.
  localparam int RULES = 16;

  localparam int R_RESET_QUIET = 0;  // outputs low during reset
  localparam int R_LITE_READY = 1;  // AXI4-Lite ready in the first cycle out of reset
  localparam int R_RESP_READY = 2;  // bready and rready high out of reset
  localparam int R_AW_STABLE = 3;  // write address held until taken
  localparam int R_W_STABLE = 4;  // write data held until taken
  localparam int R_AR_STABLE = 5;  // read address held until taken
  localparam int R_LITE_B_STABLE = 6;  // AXI4-Lite write response held
  localparam int R_LITE_R_STABLE = 7;  // AXI4-Lite read response held
  localparam int R_WSTRB = 8;  // whole beats
  localparam int R_AW_FIELDS = 9;  // length, size, burst, cache, prot, lock
  localparam int R_AW_PAGE = 10;  // no 4 KB crossing
  localparam int R_AR_FIELDS = 11;  // two-beat reads, fixed attributes
  localparam int R_RESP_LATE = 12;  // bready and rready low in the first cycle
  localparam int R_TRIG_PULSE = 13;  // one-cycle trigger
  localparam int R_DELAY_FULL = 14;  // delay line queue full

  logic [RULES-1:0]       rule_fail_r;
  logic [RULES-1:0][31:0] rule_cycle_r;

  initial begin
    rule_fail_r  = '0;
    rule_cycle_r = '0;
  end

  logic        p_awvalid;
  logic        p_awready;
  logic [51:0] p_aw;
  logic        p_wvalid;
  logic        p_wready;
  logic [72:0] p_w;
  logic        p_arvalid;
  logic        p_arready;
  logic [51:0] p_ar;
  logic        p_lbvalid;
  logic        p_lbready;
  logic [ 1:0] p_lb;
  logic        p_lrvalid;
  logic        p_lrready;
  logic [33:0] p_lr;
  logic        p_trig;

  logic [51:0] now_aw;
  logic [72:0] now_w;
  logic [51:0] now_ar;
  logic [12:0] aw_end;

  assign now_aw = {
    mst_awid, mst_awaddr, mst_awlen, mst_awsize, mst_awburst, mst_awlock, mst_awcache, mst_awprot
  };
  assign now_w = {mst_wdata, mst_wstrb, mst_wlast};
  assign now_ar = {
    mst_arid, mst_araddr, mst_arlen, mst_arsize, mst_arburst, mst_arlock, mst_arcache, mst_arprot
  };
  assign aw_end = {1'b0, mst_awaddr[11:0]} + ({5'd0, mst_awlen} + 13'd1) * 13'd8;

  logic [RULES-1:0] rule_now;

  always_comb begin
    rule_now = '0;
    if (!rst_n && !rst_n_prev && reset_count_r > 5'd2) begin
      rule_now[R_RESET_QUIET] = dut_awready || dut_wready || dut_arready || dut_bvalid
                             || dut_rvalid || mst_awvalid || mst_wvalid || mst_arvalid
                             || mst_bready || mst_rready || laser_trig;
    end
    if (first_cycle) begin
      rule_now[R_LITE_READY] = !(dut_awready && dut_wready && dut_arready);
      rule_now[R_RESP_LATE]  = mst_bready || mst_rready;
    end
    if (rst_n && rst_n_prev) begin
      rule_now[R_RESP_READY] = !(mst_bready && mst_rready);
      rule_now[R_AW_STABLE] = p_awvalid && !p_awready && !(mst_awvalid && now_aw == p_aw);
      rule_now[R_W_STABLE] = p_wvalid && !p_wready && !(mst_wvalid && now_w == p_w);
      rule_now[R_AR_STABLE] = p_arvalid && !p_arready && !(mst_arvalid && now_ar == p_ar);
      rule_now[R_LITE_B_STABLE] = p_lbvalid && !p_lbready && !(dut_bvalid && dut_bresp == p_lb);
      rule_now[R_LITE_R_STABLE] = p_lrvalid && !p_lrready
                               && !(dut_rvalid && {dut_rresp, dut_rdata} == p_lr);
      rule_now[R_TRIG_PULSE] = laser_trig && p_trig;
      rule_now[R_DELAY_FULL] = lat_overflow;
    end
    if (rst_n) begin
      rule_now[R_WSTRB] = mst_wvalid && mst_wstrb != 8'hFF;
      rule_now[R_AW_FIELDS] = mst_awvalid && (mst_awlen > 8'd15 || mst_awsize != 3'b011
                           || mst_awburst != 2'b01 || mst_awlock || mst_awcache != 4'b0011
                           || mst_awprot != 3'b010 || mst_awaddr[2:0] != 3'd0);
      rule_now[R_AW_PAGE] = mst_awvalid && aw_end > 13'd4096;
      rule_now[R_AR_FIELDS] = mst_arvalid && (mst_arlen != 8'd1 || mst_arsize != 3'b011
                           || mst_arburst != 2'b01 || mst_arlock || mst_arcache != 4'b0011
                           || mst_arprot != 3'b010 || mst_araddr[3:0] != 4'd0);
    end
  end

  always @(posedge clk) begin
    p_awvalid <= mst_awvalid;
    p_awready <= axi_awready;
    p_aw      <= now_aw;
    p_wvalid  <= mst_wvalid;
    p_wready  <= axi_wready;
    p_w       <= now_w;
    p_arvalid <= mst_arvalid;
    p_arready <= axi_arready;
    p_ar      <= now_ar;
    p_lbvalid <= dut_bvalid;
    p_lbready <= dut_bready;
    p_lb      <= dut_bresp;
    p_lrvalid <= dut_rvalid;
    p_lrready <= dut_rready;
    p_lr      <= {dut_rresp, dut_rdata};
    p_trig    <= laser_trig;
    for (int rule = 0; rule < RULES; rule++) begin
      if (rule_now[rule] && !rule_fail_r[rule]) begin
        rule_fail_r[rule]  <= 1'b1;
        rule_cycle_r[rule] <= cycle_count_r;
      end
    end
  end

endmodule

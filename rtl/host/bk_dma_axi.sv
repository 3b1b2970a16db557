// ============================================================================
// bk_dma_axi.sv : AXI4 manager port shared by the two rings
// ============================================================================

module bk_dma_axi
  import bk_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // rings
    input  logic [ NUM_RINGS-1:0]                  i_ar_valid,
    input  logic [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] i_ar_addr,
    output logic [ NUM_RINGS-1:0]                  o_ar_ready,
    output logic [ NUM_RINGS-1:0]                  o_r_valid,
    output logic [AXI_DATA_W-1:0]                  o_r_data,
    output logic [           1:0]                  o_r_resp,
    output logic                                   o_r_last,
    input  logic [ NUM_RINGS-1:0]                  i_aw_valid,
    input  logic [ NUM_RINGS-1:0][ AXI_ADDR_W-1:0] i_aw_addr,
    input  logic [ NUM_RINGS-1:0][BURST_LEN_W-1:0] i_aw_len,
    output logic [ NUM_RINGS-1:0]                  o_aw_ready,
    input  logic [ NUM_RINGS-1:0]                  i_w_valid,
    input  logic [ NUM_RINGS-1:0][ AXI_DATA_W-1:0] i_w_data,
    input  logic [ NUM_RINGS-1:0]                  i_w_last,
    output logic [ NUM_RINGS-1:0]                  o_w_ready,
    output logic [ NUM_RINGS-1:0]                  o_b_valid,
    output logic [           1:0]                  o_b_resp,

    // AXI4 manager
    output logic [  AXI_ID_W-1:0] o_awid,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [           7:0] o_awlen,
    output logic [           2:0] o_awsize,
    output logic [           1:0] o_awburst,
    output logic                  o_awlock,
    output logic [           3:0] o_awcache,
    output logic [           2:0] o_awprot,
    output logic                  o_awvalid,
    input  logic                  i_awready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic [AXI_STRB_W-1:0] o_wstrb,
    output logic                  o_wlast,
    output logic                  o_wvalid,
    input  logic                  i_wready,
    input  logic [  AXI_ID_W-1:0] i_bid,
    input  logic [           1:0] i_bresp,
    input  logic                  i_bvalid,
    output logic                  o_bready,
    output logic [  AXI_ID_W-1:0] o_arid,
    output logic [AXI_ADDR_W-1:0] o_araddr,
    output logic [           7:0] o_arlen,
    output logic [           2:0] o_arsize,
    output logic [           1:0] o_arburst,
    output logic                  o_arlock,
    output logic [           3:0] o_arcache,
    output logic [           2:0] o_arprot,
    output logic                  o_arvalid,
    input  logic                  i_arready,
    input  logic [  AXI_ID_W-1:0] i_rid,
    input  logic [AXI_DATA_W-1:0] i_rdata,
    input  logic [           1:0] i_rresp,
    input  logic                  i_rlast,
    input  logic                  i_rvalid,
    output logic                  o_rready
);

  typedef struct packed {logic [AXI_ID_W-1:0] id;} wq_entry_t;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic                        resp_ready_r;

  logic                        ar_valid_r;
  logic      [   AXI_ID_W-1:0] ar_id_r;
  logic      [ AXI_ADDR_W-1:0] ar_addr_r;
  logic                        ar_last_r;
  logic                        ar_load;
  logic      [  NUM_RINGS-1:0] ar_grant;

  logic                        aw_valid_r;
  logic      [   AXI_ID_W-1:0] aw_id_r;
  logic      [ AXI_ADDR_W-1:0] aw_addr_r;
  logic      [BURST_LEN_W-1:0] aw_len_r;
  logic                        aw_last_r;
  logic                        aw_load;
  logic      [  NUM_RINGS-1:0] aw_grant;

  wq_entry_t [   WQ_DEPTH-1:0] wq_r;
  logic      [   WQ_PTR_W-1:0] wq_wr_r;
  logic      [   WQ_PTR_W-1:0] wq_rd_r;
  logic      [   WQ_CNT_W-1:0] wq_cnt_r;
  wq_entry_t                   wq_head;
  logic                        wq_push;
  logic                        wq_pop;
  logic                        w_hs;

  // ==========================================================================
  // Ring arbitration
  // ==========================================================================

  // Two requesters, so round robin reduces to serving the ring that was not
  // served last when both ask.
  function automatic logic [NUM_RINGS-1:0] pick(input logic [NUM_RINGS-1:0] request,
                                                input logic last);
    logic [NUM_RINGS-1:0] grant;
    grant = '0;
    if (request[0] && request[1]) begin
      grant[~last] = 1'b1;
    end else begin
      grant = request;
    end
    return grant;
  endfunction

  // ==========================================================================
  // Read address slice
  // ==========================================================================

  assign ar_load    = !ar_valid_r || i_arready;
  assign ar_grant   = pick(i_ar_valid, ar_last_r);
  assign o_ar_ready = ar_load ? ar_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= 1'b0;
      ar_last_r  <= 1'b0;
    end else if (ar_load) begin
      ar_valid_r <= |i_ar_valid;
      if (|i_ar_valid) begin
        ar_last_r <= ar_grant[1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load && |i_ar_valid) begin
      ar_id_r   <= ar_grant[1];
      ar_addr_r <= ar_grant[1] ? i_ar_addr[1] : i_ar_addr[0];
    end
  end

  assign o_arid    = ar_id_r;
  assign o_araddr  = ar_addr_r;
  assign o_arlen   = 8'd1;
  assign o_arsize  = AXI_SIZE_8B;
  assign o_arburst = AXI_INCR;
  assign o_arlock  = 1'b0;
  assign o_arcache = AXI_CACHE;
  assign o_arprot  = AXI_PROT;
  assign o_arvalid = ar_valid_r & i_rst_n;

  // ==========================================================================
  // Write address slice
  // ==========================================================================

  // A burst enters the order queue as it enters the slice, so its data can be
  // offered before its address is taken. AXI4 lets a subordinate wait for
  // WVALID before it raises AWREADY.
  assign aw_load    = (!aw_valid_r || i_awready) && (wq_cnt_r != WQ_CNT_W'(WQ_DEPTH));
  assign aw_grant   = pick(i_aw_valid, aw_last_r);
  assign o_aw_ready = aw_load ? aw_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_last_r  <= 1'b0;
    end else if (aw_load) begin
      aw_valid_r <= |i_aw_valid;
      if (|i_aw_valid) begin
        aw_last_r <= aw_grant[1];
      end
    end else if (i_awready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load && |i_aw_valid) begin
      aw_id_r   <= aw_grant[1];
      aw_addr_r <= aw_grant[1] ? i_aw_addr[1] : i_aw_addr[0];
      aw_len_r  <= aw_grant[1] ? i_aw_len[1] : i_aw_len[0];
    end
  end

  assign o_awid    = aw_id_r;
  assign o_awaddr  = aw_addr_r;
  assign o_awlen   = 8'(aw_len_r);
  assign o_awsize  = AXI_SIZE_8B;
  assign o_awburst = AXI_INCR;
  assign o_awlock  = 1'b0;
  assign o_awcache = AXI_CACHE;
  assign o_awprot  = AXI_PROT;
  assign o_awvalid = aw_valid_r & i_rst_n;

  // ==========================================================================
  // Write order queue and write data
  // ==========================================================================

  assign wq_push   = aw_load && |i_aw_valid;
  assign wq_head   = wq_r[wq_rd_r];

  assign o_wvalid  = (wq_cnt_r != '0) && i_w_valid[wq_head.id] && i_rst_n;
  assign o_wdata   = i_w_data[wq_head.id];
  assign o_wstrb   = '1;
  assign o_wlast   = i_w_last[wq_head.id];

  assign w_hs      = o_wvalid && i_wready;
  assign wq_pop    = w_hs && o_wlast;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_w_ready
    assign o_w_ready[r] = (wq_cnt_r != '0) && (wq_head.id == AXI_ID_W'(r)) && i_wready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_wr_r  <= '0;
      wq_rd_r  <= '0;
      wq_cnt_r <= '0;
    end else begin
      if (wq_push) begin
        wq_wr_r <= wq_wr_r + 1'b1;
      end
      if (wq_pop) begin
        wq_rd_r <= wq_rd_r + 1'b1;
      end
      if (wq_push != wq_pop) begin
        wq_cnt_r <= wq_push ? wq_cnt_r + 1'b1 : wq_cnt_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_push) begin
      wq_r[wq_wr_r] <= '{id: aw_grant[1]};
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  // Every response is taken, from the cycle after the first cycle out of
  // reset. Registered valid and ready outputs are gated by the reset input as
  // well, because a synchronous reset leaves a flop high in its first cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resp_ready_r <= 1'b0;
    end else begin
      resp_ready_r <= 1'b1;
    end
  end

  assign o_bready = resp_ready_r & i_rst_n;
  assign o_rready = resp_ready_r & i_rst_n;

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_resp
    assign o_r_valid[r] = i_rvalid && resp_ready_r && (i_rid == AXI_ID_W'(r));
    assign o_b_valid[r] = i_bvalid && resp_ready_r && (i_bid == AXI_ID_W'(r));
  end

  assign o_r_data = i_rdata;
  assign o_r_resp = i_rresp;
  assign o_r_last = i_rlast;
  assign o_b_resp = i_bresp;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // requests held with every attribute until taken, also proved in formal/dma
  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid && !i_awready |=> o_awvalid && $stable(o_awid) && $stable(o_awaddr) && $stable(o_awlen)
      && $stable(o_awsize) && $stable(o_awburst) && $stable(o_awlock) && $stable(o_awcache)
      && $stable(o_awprot));

  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_arvalid && !i_arready |=> o_arvalid && $stable(o_arid) && $stable(o_araddr) && $stable(o_arlen)
      && $stable(o_arsize) && $stable(o_arburst) && $stable(o_arlock) && $stable(o_arcache)
      && $stable(o_arprot));

  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wvalid && !i_wready |=> o_wvalid && $stable(o_wdata) && $stable(o_wstrb) && $stable(o_wlast));

  // The burst in the address slice has its data queued or already sent, so
  // WVALID never waits for AWREADY.
  logic slice_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || aw_load) begin
      slice_sent_r <= 1'b0;
    end else if (wq_pop && (wq_cnt_r == WQ_CNT_W'(1))) begin
      slice_sent_r <= 1'b1;
    end
  end

  a_slice_data_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_awvalid |-> wq_cnt_r != '0 || slice_sent_r);

  a_wq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wq_push && !wq_pop |-> wq_cnt_r < WQ_CNT_W'(WQ_DEPTH));

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(ar_grant) && $onehot0(aw_grant));

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_awvalid && !o_wvalid && !o_arvalid && !o_bready && !o_rready);

  a_known_responses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_bvalid, i_rvalid}));
`endif
// verilog_format: on

endmodule

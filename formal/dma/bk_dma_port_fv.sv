// ============================================================================
// bk_dma_port_fv.sv : AXI4 manager held-request proof harness
// ============================================================================

module bk_dma_port_fv
  import bk_dma_pkg::*;
  import bk_dma_fv_pkg::*;
(
    input logic                       i_clk,
    input ring_free_t [NUM_RINGS-1:0] i_ring,
    input sub_free_t                  i_sub
);

  // ==========================================================================
  // Design
  // ==========================================================================

  logic rst_n;

  bk_dma_pair_fv u_pair (
      .i_clk  (i_clk),
      .i_ring (i_ring),
      .i_sub  (i_sub),
      .o_rst_n(rst_n)
  );

  // ==========================================================================
  // Held requests
  // ==========================================================================

  // A valid that was not taken stays up in the next cycle with the same
  // payload, whatever the subordinate does.
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
  } addr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } data_req_t;

  addr_req_t aw_req;
  addr_req_t ar_req;
  data_req_t w_req;
  addr_req_t aw_req_r;
  addr_req_t ar_req_r;
  data_req_t w_req_r;
  logic      aw_wait_r;
  logic      ar_wait_r;
  logic      w_wait_r;

  assign aw_req = '{
          u_pair.awid,
          u_pair.awaddr,
          u_pair.awlen,
          u_pair.awsize,
          u_pair.awburst,
          u_pair.awlock,
          u_pair.awcache,
          u_pair.awprot
      };
  assign ar_req = '{
          u_pair.arid,
          u_pair.araddr,
          u_pair.arlen,
          u_pair.arsize,
          u_pair.arburst,
          u_pair.arlock,
          u_pair.arcache,
          u_pair.arprot
      };
  assign w_req = '{u_pair.wdata, u_pair.wstrb, u_pair.wlast};

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      aw_wait_r <= 1'b0;
      ar_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else begin
      aw_wait_r <= u_pair.awvalid && !i_sub.awready;
      ar_wait_r <= u_pair.arvalid && !i_sub.arready;
      w_wait_r  <= u_pair.wvalid && !i_sub.wready;
    end
    aw_req_r <= aw_req;
    ar_req_r <= ar_req;
    w_req_r  <= w_req;
  end

  always_comb begin
    if (rst_n) begin
`ifndef DMA_NO_AW
      assert (!aw_wait_r || (u_pair.awvalid && (aw_req == aw_req_r)));
`endif
`ifndef DMA_NO_AR
      assert (!ar_wait_r || (u_pair.arvalid && (ar_req == ar_req_r)));
`endif
`ifndef DMA_NO_W
      assert (!w_wait_r || (u_pair.wvalid && (w_req == w_req_r)));
`endif
    end
  end

  // a waiting request of each kind, a record and an export burst waiting for
  // their data together, and a burst whose data are complete ahead of its
  // address
  always_comb begin
    if (rst_n) begin
      cover (aw_wait_r && ar_wait_r && w_wait_r);
      cover (u_pair.ahead_r != '0);
      cover (w_wait_r && (u_pair.u_axi.wq_cnt_r == 3'd2) && (u_pair.u_axi.wq_r[u_pair.u_axi.wq_rd_r].id !=
                                                      u_pair.u_axi.wq_r[u_pair.u_axi.wq_rd_r+1'b1].id));
    end
  end

endmodule

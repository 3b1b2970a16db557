// ============================================================================
// bk_axil_slave.sv : AXI4-Lite slave onto the register bus
// ============================================================================

module bk_axil_slave
  import bk_pkg::*;
  import bk_dma_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [REG_ADDR_W-1:0] i_awaddr,
    input  logic [           2:0] i_awprot,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [          31:0] i_wdata,
    input  logic [           3:0] i_wstrb,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [           1:0] o_bresp,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [REG_ADDR_W-1:0] i_araddr,
    input  logic [           2:0] i_arprot,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [          31:0] o_rdata,
    output logic [           1:0] o_rresp,

    // register bus
    output logic                  o_reg_req,
    output logic                  o_reg_write,
    output logic [REG_ADDR_W-1:0] o_reg_addr,
    output logic [          31:0] o_reg_wdata,
    output logic [           3:0] o_reg_strb,
    input  logic [          31:0] i_reg_rdata,
    input  logic                  i_reg_err
);

  // held requests
  logic                  aw_full_r;
  logic [REG_ADDR_W-1:0] aw_addr_r;
  logic                  w_full_r;
  logic [          31:0] w_data_r;
  logic [           3:0] w_strb_r;
  logic                  ar_full_r;
  logic [REG_ADDR_W-1:0] ar_addr_r;

  // responses
  logic                  r_flight_r;
  logic                  w_flight_r;
  logic                  b_valid_r;
  logic [           1:0] b_resp_r;
  logic                  r_valid_r;
  logic [          31:0] r_data_r;
  logic [           1:0] r_resp_r;

  logic                  aw_take;
  logic                  w_take;
  logic                  ar_take;
  logic                  do_read;
  logic                  do_write;

  // ==========================================================================
  // Request capture
  // ==========================================================================

  // Ready follows the reset input so that it is low in every reset cycle and
  // high in the first cycle after reset.
  assign o_awready = i_rst_n & ~aw_full_r;
  assign o_wready  = i_rst_n & ~w_full_r;
  assign o_arready = i_rst_n & ~ar_full_r;

  assign aw_take   = i_awvalid & o_awready;
  assign w_take    = i_wvalid & o_wready;
  assign ar_take   = i_arvalid & o_arready;

  // One access per cycle, the read first. A request in flight counts as a
  // waiting response of its kind.
  assign do_read   = ar_full_r & ~r_flight_r & ~r_valid_r;
  assign do_write  = aw_full_r & w_full_r & ~w_flight_r & ~b_valid_r & ~do_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      ar_full_r <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_r <= 1'b1;
      end else if (do_write) begin
        aw_full_r <= 1'b0;
      end

      if (w_take) begin
        w_full_r <= 1'b1;
      end else if (do_write) begin
        w_full_r <= 1'b0;
      end

      if (ar_take) begin
        ar_full_r <= 1'b1;
      end else if (do_read) begin
        ar_full_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      aw_addr_r <= i_awaddr;
    end
    if (w_take) begin
      w_data_r <= i_wdata;
      w_strb_r <= i_wstrb;
    end
    if (ar_take) begin
      ar_addr_r <= i_araddr;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================

  assign o_reg_req   = do_read | do_write;
  assign o_reg_write = do_write;
  assign o_reg_addr  = do_write ? aw_addr_r : ar_addr_r;
  assign o_reg_wdata = w_data_r;
  assign o_reg_strb  = do_write ? w_strb_r : 4'b0000;

  // ==========================================================================
  // Responses
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_flight_r <= 1'b0;
      b_valid_r  <= 1'b0;
      b_resp_r   <= RESP_OKAY;
      r_flight_r <= 1'b0;
      r_valid_r  <= 1'b0;
      r_data_r   <= '0;
      r_resp_r   <= RESP_OKAY;
    end else begin
      w_flight_r <= do_write;
      r_flight_r <= do_read;

      // the error of an access arrives in the cycle after it is performed
      if (w_flight_r) begin
        b_valid_r <= 1'b1;
        b_resp_r  <= i_reg_err ? RESP_SLVERR : RESP_OKAY;
      end else if (i_bready) begin
        b_valid_r <= 1'b0;
      end

      if (r_flight_r) begin
        r_valid_r <= 1'b1;
        r_data_r  <= i_reg_err ? 32'd0 : i_reg_rdata;
        r_resp_r  <= i_reg_err ? RESP_SLVERR : RESP_OKAY;
      end else if (i_rready) begin
        r_valid_r <= 1'b0;
      end
    end
  end

  assign o_bvalid = b_valid_r & i_rst_n;
  assign o_bresp  = b_resp_r;
  assign o_rvalid = r_valid_r & i_rst_n;
  assign o_rdata  = r_data_r;
  assign o_rresp  = r_resp_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic unused_prot;
  assign unused_prot = ^{i_awprot, i_arprot};

  // manager behaviour assumed by the slave
  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_awvalid && !o_awready |=> i_awvalid && $stable(i_awaddr));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wvalid && !o_wready |=> i_wvalid && $stable(i_wdata) && $stable(i_wstrb));

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_arvalid && !o_arready |=> i_arvalid && $stable(i_araddr));

  // slave responses held until taken
  a_b_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bvalid && !i_bready |=> o_bvalid && $stable(o_bresp));

  a_r_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rvalid && !i_rready |=> o_rvalid && $stable(o_rdata) && $stable(o_rresp));

  // one register access per cycle, never two of a kind in a row
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(do_read && do_write));

  a_read_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_read |=> !do_read);

  a_write_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) do_write |=> !do_write);

  // a request in flight finds no response of its kind waiting and raises one
  a_read_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    r_flight_r |-> !r_valid_r && !do_read ##1 r_valid_r);

  a_write_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    w_flight_r |-> !b_valid_r && !do_write ##1 b_valid_r);

  a_quiet_in_reset :
  assert property (@(posedge i_clk)
    !i_rst_n |-> !o_awready && !o_wready && !o_arready && !o_bvalid && !o_rvalid);
`else
  logic unused_prot;
  assign unused_prot = ^{i_awprot, i_arprot};
`endif
// verilog_format: on

endmodule

// ============================================================================
// bk_apb_slave.sv : APB4 slave onto the register bus
// ============================================================================

module bk_apb_slave
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

    output logic                  o_reg_req,
    output logic                  o_reg_write,
    output logic [REG_ADDR_W-1:0] o_reg_addr,
    output logic [          31:0] o_reg_wdata,
    output logic [           3:0] o_reg_strb,
    input  logic [          31:0] i_reg_rdata,
    input  logic                  i_reg_err
);

  logic setup;
  logic access;
  logic read_due_r;
  logic late_read;

  // ==========================================================================
  // Register request
  // ==========================================================================

  // The register files return read data and the address error from flops one
  // cycle after the address, so a read is requested in its setup phase and
  // answered in its access phase, with no wait states. A write is requested
  // in its access phase and its error is that of the setup-phase address,
  // which APB holds. Ready is low in every reset cycle.
  assign setup     = i_psel & ~i_penable & i_rst_n;
  assign access    = i_psel & i_penable & i_rst_n;

  // A read whose setup phase fell in reset was not requested, and its access
  // phase, held by the low ready, reaches the first cycle after reset. It is
  // requested there and gets one wait state, so its data and error arrive in
  // the next cycle, where ready is high.
  assign late_read = access & ~i_pwrite & ~read_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_due_r <= 1'b0;
    end else begin
      read_due_r <= o_reg_req & ~o_reg_write;
    end
  end

  assign o_reg_req   = i_pwrite ? access : (setup | late_read);
  assign o_reg_write = i_pwrite;
  assign o_reg_addr  = i_paddr;
  assign o_reg_wdata = i_pwdata;
  assign o_reg_strb  = i_pwrite ? i_pstrb : 4'b0000;

  assign o_prdata    = (access & ~i_pwrite & ~late_read) ? i_reg_rdata : 32'd0;
  assign o_pready    = i_rst_n & ~late_read;
  assign o_pslverr   = access & ~late_read & i_reg_err;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  logic unused_prot;
  assign unused_prot = ^i_pprot;

  logic setup_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      setup_r <= 1'b0;
    end else begin
      setup_r <= i_psel & ~i_penable;
    end
  end

  // master behaviour assumed by the slave
  a_enable_needs_sel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_penable |-> i_psel);

  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_r |-> i_psel & i_penable);

  a_access_then_idle_or_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access && o_pready |=> ~i_penable);

  a_wait_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && !o_pready |=> access && $stable(i_paddr) && $stable(i_pwrite));

  a_stable_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_r |-> $stable(i_paddr) && $stable(i_pwrite));

  a_stable_wdata :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) setup_r && i_pwrite |-> $stable(i_pwdata) && $stable(i_pstrb));

  a_known_controls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_psel, i_penable}));

  a_known_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_psel |-> !$isunknown(i_pwrite));

  // one register request per transfer, a read in its setup phase
  a_read_in_setup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reg_req && !o_reg_write |-> (setup || late_read) ##1 access && !i_pwrite && !o_reg_req);

  // the only wait state is that of a read set up in reset
  a_wait_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) late_read |-> !$past(i_rst_n));

  // the late read is answered in the next cycle, on the address it requested
  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    late_read |=> access && o_pready && !i_pwrite && $stable(i_paddr));

  // the data and error of a completing access belong to the previous
  // cycle's address, which must be the address of the transfer
  a_answer_address :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    access && o_pready |-> $stable(i_paddr) && $stable(i_pwrite));

  a_write_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_reg_req && o_reg_write |-> access);

  a_no_request_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_reg_req);
`else
  logic unused_prot;
  assign unused_prot = ^i_pprot;
`endif
// verilog_format: on

endmodule

// ============================================================================
// tb_host.sv : host unit testbench top with APB4 slave
// ============================================================================

module tb_host
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4, named for the bus driver
    input  logic                  s_apb_psel,
    input  logic                  s_apb_penable,
    input  logic                  s_apb_pwrite,
    input  logic [REG_ADDR_W-1:0] s_apb_paddr,
    input  logic [          31:0] s_apb_pwdata,
    input  logic [           3:0] s_apb_pstrb,
    input  logic [           2:0] s_apb_pprot,
    output logic [          31:0] s_apb_prdata,
    output logic                  s_apb_pready,
    output logic                  s_apb_pslverr,

    // record stream, named for the stream sink
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic        m_axis_tlast,

    output logic o_irq,

    output logic [            NUM_CTX*$bits(ctx_t)-1:0] o_ctx,
    output logic [NUM_CTX*NUM_CH*$bits(chan_cfg_t)-1:0] o_chan_ctx,
    output logic [                           CTX_W-1:0] o_ctx_cur,
    input  logic                                        i_col_boundary,
    input  logic [                         NUM_CTX-1:0] i_ctx_busy,

    output logic               o_enable,
    output logic               o_stop,
    output logic               o_abort,
    output logic               o_dither_en,
    output logic [       15:0] o_dither_seed,
    input  logic [        2:0] i_seq_state,
    input  logic [        1:0] i_bank_clear,
    input  logic [CNT32_W-1:0] i_idle_cycles,
    input  logic               i_overrun,
    input  logic               i_stopped,
    input  logic               i_port_err,

    output logic             o_cal,
    output logic [CAL_W-1:0] o_cal_cols,
    input  logic             i_cal_pending,
    input  logic             i_calibrated,
    input  logic             i_cal_busy,
    input  logic             i_cal_done,
    output logic             o_wsel_write,
    output logic [ CH_W-1:0] o_wsel_ch,
    output logic [      3:0] o_wsel_tap,
    input  logic [  W_W-1:0] i_wdata,
    input  logic             i_wdata_valid,

    input logic        i_rec_valid,
    input logic [ 1:0] i_rec_kind,
    input logic [63:0] i_rec_data,

    input logic       i_lost_valid,
    input logic [1:0] i_lost_count,

    output logic [        5:0] o_cnt_sel,
    output logic               o_cnt_clear,
    input  logic [CNT32_W-1:0] i_cnt_offered,
    input  logic [CNT32_W-1:0] i_cnt_accepted,
    input  logic [CNT32_W-1:0] i_cnt_trunc,
    input  logic [CNT32_W-1:0] i_cnt_notkept,
    input  logic [CNT32_W-1:0] i_cnt_order,
    input  logic [CNT32_W-1:0] i_cnt_port
);

  logic                                   reg_req;
  logic                                   reg_write;
  logic      [REG_ADDR_W-1:0]             reg_addr;
  logic      [          31:0]             reg_wdata;
  logic      [           3:0]             reg_strb;
  logic      [          31:0]             reg_rdata;
  logic                                   reg_err;
  ctx_t      [   NUM_CTX-1:0]             ctx;
  chan_cfg_t [   NUM_CTX-1:0][NUM_CH-1:0] chan_ctx;

  assign o_ctx      = ctx;
  assign o_chan_ctx = chan_ctx;

  bk_apb_slave u_apb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_psel     (s_apb_psel),
      .i_penable  (s_apb_penable),
      .i_pwrite   (s_apb_pwrite),
      .i_paddr    (s_apb_paddr),
      .i_pwdata   (s_apb_pwdata),
      .i_pstrb    (s_apb_pstrb),
      .i_pprot    (s_apb_pprot),
      .o_prdata   (s_apb_prdata),
      .o_pready   (s_apb_pready),
      .o_pslverr  (s_apb_pslverr),
      .o_reg_req  (reg_req),
      .o_reg_write(reg_write),
      .o_reg_addr (reg_addr),
      .o_reg_wdata(reg_wdata),
      .o_reg_strb (reg_strb),
      .i_reg_rdata(reg_rdata),
      .i_reg_err  (reg_err)
  );

  bk_host #(
      .NUM_CH(NUM_CH)
  ) u_host (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (reg_req),
      .i_reg_write   (reg_write),
      .i_reg_addr    (reg_addr),
      .i_reg_wdata   (reg_wdata),
      .i_reg_strb    (reg_strb),
      .o_reg_rdata   (reg_rdata),
      .o_reg_err     (reg_err),
      .o_rec_tvalid  (m_axis_tvalid),
      .i_rec_tready  (m_axis_tready),
      .o_rec_tdata   (m_axis_tdata),
      .o_rec_tlast   (m_axis_tlast),
      .o_irq         (o_irq),
      .o_ctx         (ctx),
      .o_chan_ctx    (chan_ctx),
      .o_ctx_cur     (o_ctx_cur),
      .i_col_boundary(i_col_boundary),
      .i_ctx_busy    (i_ctx_busy),
      .o_enable      (o_enable),
      .o_stop        (o_stop),
      .o_abort       (o_abort),
      .o_dither_en   (o_dither_en),
      .o_dither_seed (o_dither_seed),
      .i_seq_state   (seq_state_e'(i_seq_state)),
      .i_bank_clear  (i_bank_clear),
      .i_idle_cycles (i_idle_cycles),
      .i_overrun     (i_overrun),
      .i_stopped     (i_stopped),
      .i_port_err    (i_port_err),
      .o_cal         (o_cal),
      .o_cal_cols    (o_cal_cols),
      .i_cal_pending (i_cal_pending),
      .i_calibrated  (i_calibrated),
      .i_cal_busy    (i_cal_busy),
      .i_cal_done    (i_cal_done),
      .o_wsel_write  (o_wsel_write),
      .o_wsel_ch     (o_wsel_ch),
      .o_wsel_tap    (o_wsel_tap),
      .i_wdata       (i_wdata),
      .i_wdata_valid (i_wdata_valid),
      .i_rec_valid   (i_rec_valid),
      .i_rec_kind    (rec_kind_e'(i_rec_kind)),
      .i_rec_data    (i_rec_data),
      .i_lost_valid  (i_lost_valid),
      .i_lost_count  (i_lost_count),
      .o_cnt_sel     (o_cnt_sel),
      .o_cnt_clear   (o_cnt_clear),
      .i_cnt_offered (i_cnt_offered),
      .i_cnt_accepted(i_cnt_accepted),
      .i_cnt_trunc   (i_cnt_trunc),
      .i_cnt_notkept (i_cnt_notkept),
      .i_cnt_order   (i_cnt_order),
      .i_cnt_port    (i_cnt_port)
  );

endmodule

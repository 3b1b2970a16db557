// ============================================================================
// bk_host.sv : registers, contexts, interrupts and record buffer
// ============================================================================

module bk_host
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // register bus, response in the request cycle
    input  logic                  i_reg_req,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [          31:0] i_reg_wdata,
    input  logic [           3:0] i_reg_strb,
    output logic [          31:0] o_reg_rdata,
    output logic                  o_reg_err,

    // record stream out
    output logic        o_rec_tvalid,
    input  logic        i_rec_tready,
    output logic [63:0] o_rec_tdata,
    output logic        o_rec_tlast,

    output logic o_irq,

    // contexts
    output ctx_t      [NUM_CTX-1:0]             o_ctx,
    output chan_cfg_t [NUM_CTX-1:0][NUM_CH-1:0] o_chan_ctx,
    output logic      [  CTX_W-1:0]             o_ctx_cur,
    input  logic                                i_col_boundary,
    input  logic      [NUM_CTX-1:0]             i_ctx_busy,

    // sequencer commands and status
    output logic                     o_enable,
    output logic                     o_stop,
    output logic                     o_abort,
    output logic                     o_dither_en,
    output logic       [       15:0] o_dither_seed,
    input  seq_state_e               i_seq_state,
    input  logic       [        1:0] i_bank_clear,
    input  logic       [CNT32_W-1:0] i_idle_cycles,
    input  logic                     i_overrun,
    input  logic                     i_stopped,
    input  logic                     i_port_err,

    // crosstalk canceller
    output logic                    o_cal,
    output logic        [CAL_W-1:0] o_cal_cols,
    input  logic                    i_cal_pending,
    input  logic                    i_calibrated,
    input  logic                    i_cal_busy,
    input  logic                    i_cal_done,
    output logic                    o_wsel_write,
    output logic        [ CH_W-1:0] o_wsel_ch,
    output logic        [      3:0] o_wsel_tap,
    input  logic signed [  W_W-1:0] i_wdata,
    input  logic                    i_wdata_valid,

    // records from the DSP path
    input logic             i_rec_valid,
    input rec_kind_e        i_rec_kind,
    input logic      [63:0] i_rec_data,

    // columns the sequencer ends without a record
    input logic       i_lost_valid,
    input logic [1:0] i_lost_count,

    // per-channel counters
    output logic [        5:0] o_cnt_sel,
    output logic               o_cnt_clear,
    input  logic [CNT32_W-1:0] i_cnt_offered,
    input  logic [CNT32_W-1:0] i_cnt_accepted,
    input  logic [CNT32_W-1:0] i_cnt_trunc,
    input  logic [CNT32_W-1:0] i_cnt_notkept,
    input  logic [CNT32_W-1:0] i_cnt_order,
    input  logic [CNT32_W-1:0] i_cnt_port
);

  logic col_ready;
  logic col_drop;
  logic col_done;
  logic rec_err;

  // ==========================================================================
  // Register file and contexts
  // ==========================================================================

  bk_host_regs #(
      .NUM_CH(NUM_CH)
  ) u_regs (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_req     (i_reg_req),
      .i_reg_write   (i_reg_write),
      .i_reg_addr    (i_reg_addr),
      .i_reg_wdata   (i_reg_wdata),
      .i_reg_strb    (i_reg_strb),
      .o_reg_rdata   (o_reg_rdata),
      .o_reg_err     (o_reg_err),
      .o_irq         (o_irq),
      .o_ctx         (o_ctx),
      .o_chan_ctx    (o_chan_ctx),
      .o_ctx_cur     (o_ctx_cur),
      .i_col_boundary(i_col_boundary),
      .i_ctx_busy    (i_ctx_busy),
      .o_enable      (o_enable),
      .o_stop        (o_stop),
      .o_abort       (o_abort),
      .o_dither_en   (o_dither_en),
      .o_dither_seed (o_dither_seed),
      .i_seq_state   (i_seq_state),
      .i_bank_clear  (i_bank_clear),
      .i_idle_cycles (i_idle_cycles),
      .i_overrun     (i_overrun),
      .i_stopped     (i_stopped),
      .i_port_err    (i_port_err),
      .i_col_ready   (col_ready),
      .i_col_drop    (col_drop),
      .i_col_done    (col_done),
      .i_rec_err     (rec_err),
      .i_lost_valid  (i_lost_valid),
      .i_lost_count  (i_lost_count),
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
      .o_cnt_sel     (o_cnt_sel),
      .o_cnt_clear   (o_cnt_clear),
      .i_cnt_offered (i_cnt_offered),
      .i_cnt_accepted(i_cnt_accepted),
      .i_cnt_trunc   (i_cnt_trunc),
      .i_cnt_notkept (i_cnt_notkept),
      .i_cnt_order   (i_cnt_order),
      .i_cnt_port    (i_cnt_port)
  );

  // ==========================================================================
  // Record buffer
  // ==========================================================================

  bk_rec_buf u_rec_buf (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rec_valid(i_rec_valid),
      .i_rec_kind (i_rec_kind),
      .i_rec_data (i_rec_data),
      .o_tvalid   (o_rec_tvalid),
      .i_tready   (i_rec_tready),
      .o_tdata    (o_rec_tdata),
      .o_tlast    (o_rec_tlast),
      .o_col_ready(col_ready),
      .o_col_drop (col_drop),
      .o_col_done (col_done),
      .o_rec_err  (rec_err)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rec_tvalid && !i_rec_tready |=> o_rec_tvalid && $stable(
      o_rec_tdata
  ) && $stable(
      o_rec_tlast
  ));

  // no record is offered while the unit is in reset
  a_stream_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_rec_tvalid);

  // the counters are sampled as their data leave, so only other reads hold
  logic counter_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      counter_read_r <= 1'b0;
    end else if (i_reg_req && !i_reg_write) begin
      counter_read_r <= (i_reg_addr >= REG_CNT_OFFERED) && (i_reg_addr <= REG_CNT_PORT);
    end
  end

  // read data change only after a read request
  a_read_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_reg_req && !i_reg_write) && !counter_read_r |=> $stable(
      o_reg_rdata
  ));

  // the error follows the address of the previous cycle
  a_err_follows_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $stable(
      i_reg_addr
  ) |=> $stable(
      o_reg_err
  ));
`endif

endmodule

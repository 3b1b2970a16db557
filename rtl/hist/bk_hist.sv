// ============================================================================
// bk_hist.sv : histogram engine, event and truncation memories
// ============================================================================

module bk_hist
  import bk_pkg::*;
#(
    parameter int ENG_CH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // acquisition bank from the sequencer
    input logic i_acq_bank,

    // updates from admission
    input logic        i_upd_valid,
    input hupd_t       i_upd,
    input logic        i_tr_valid,
    input hupd_t       i_tr,
    input logic  [1:0] i_pending,

    // bank hand-off
    output logic [1:0] o_released,
    input  logic [1:0] i_bank_done,
    output logic [1:0] o_cleared,
    output logic       o_init_done,

    // DSP read and clear, fixed latency HIST_RD_LAT
    input  logic                  i_rd_valid,
    input  logic                  i_rd_bank,
    input  logic   [ENG_CH_W-1:0] i_rd_ch,
    input  logic   [  PAIR_W-1:0] i_rd_pair,
    output logic                  o_rd_valid,
    output count_t [         1:0] o_rd_hist,
    output count_t [         1:0] o_rd_trunc
);

  localparam int EV_DEPTH = ENG_CH * EV_PAIRS_PER_CH;
  localparam int TR_DEPTH = ENG_CH * TR_PAIRS_PER_CH;
  localparam int EV_AW = $clog2(EV_DEPTH);
  localparam int TR_AW = $clog2(TR_DEPTH);

  // ==========================================================================
  // Word addresses
  // ==========================================================================

  // channel base in the event memory, 432 = 256 + 128 + 32 + 16
  function automatic logic [EV_AW-1:0] ev_base(input logic [ENG_CH_W-1:0] ch);
    logic [EV_AW-1:0] c;
    c = EV_AW'(ch);
    return (c << 8) + (c << 7) + (c << 5) + (c << 4);
  endfunction

  // channel base in the truncation memory, 512
  function automatic logic [TR_AW-1:0] tr_base(input logic [ENG_CH_W-1:0] ch);
    return TR_AW'(ch) << 9;
  endfunction

  logic [EV_AW-1:0] ev_upd_addr;
  logic [TR_AW-1:0] tr_upd_addr;
  logic             ev_rd_valid;
  logic [EV_AW-1:0] ev_rd_addr;
  logic [TR_AW-1:0] tr_rd_addr;

  assign ev_upd_addr = ev_base(i_upd.ch) + EV_AW'(i_upd.bin[HBIN_W-1:1]);
  assign tr_upd_addr = tr_base(i_tr.ch) + TR_AW'(i_tr.bin[HBIN_W-1:1]);

  // pairs from 432 up exist only in the truncation memory
  assign ev_rd_valid = i_rd_valid && int'(i_rd_pair) < EV_PAIRS_PER_CH;
  assign ev_rd_addr  = ev_base(i_rd_ch) + EV_AW'(i_rd_pair);
  assign tr_rd_addr  = tr_base(i_rd_ch) + TR_AW'(i_rd_pair);

  // ==========================================================================
  // Memories
  // ==========================================================================

  logic [1:0] ev_busy;
  logic [1:0] tr_busy;
  logic       ev_init_done;
  logic       tr_init_done;

  bk_hist_rmw #(
      .DEPTH (EV_DEPTH),
      .BIN_W (COUNT_W),
      .ADDR_W(EV_AW)
  ) u_event (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_upd_valid(i_upd_valid),
      .i_upd_bank (i_upd.bank),
      .i_upd_addr (ev_upd_addr),
      .i_upd_odd  (i_upd.bin[0]),
      .i_rd_valid (ev_rd_valid),
      .i_rd_bank  (i_rd_bank),
      .i_rd_addr  (ev_rd_addr),
      .o_rd_data  (o_rd_hist),
      .o_busy     (ev_busy),
      .o_init_done(ev_init_done)
  );

  bk_hist_rmw #(
      .DEPTH (TR_DEPTH),
      .BIN_W (COUNT_W),
      .ADDR_W(TR_AW)
  ) u_trunc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_upd_valid(i_tr_valid),
      .i_upd_bank (i_tr.bank),
      .i_upd_addr (tr_upd_addr),
      .i_upd_odd  (i_tr.bin[0]),
      .i_rd_valid (i_rd_valid),
      .i_rd_bank  (i_rd_bank),
      .i_rd_addr  (tr_rd_addr),
      .o_rd_data  (o_rd_trunc),
      .o_busy     (tr_busy),
      .o_init_done(tr_init_done)
  );

  assign o_init_done = ev_init_done && tr_init_done;

  // read valid
  logic [HIST_RD_LAT-1:0] rd_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= {rd_valid_r[HIST_RD_LAT-2:0], i_rd_valid};
    end
  end

  assign o_rd_valid = rd_valid_r[HIST_RD_LAT-1];

  // ==========================================================================
  // Bank release and clear state
  // ==========================================================================

  logic [1:0] upd_in;
  logic [1:0] rd_in;
  logic [1:0] done_pend_r;
  logic [1:0] cleared_r;
  logic [1:0] done_pend_nxt;
  logic [1:0] cleared_nxt;

  for (genvar b = 0; b < 2; b++) begin : g_bank_state
    localparam logic BANK = (b == 1);

    assign upd_in[b] = (i_upd_valid && i_upd.bank == BANK) || (i_tr_valid && i_tr.bank == BANK);
    assign rd_in[b] = i_rd_valid && i_rd_bank == BANK;

    // Updates presented this cycle count as in the pipeline, because the
    // pending flags may already have dropped for them.
    assign o_released[b] = o_init_done
                        && i_acq_bank != BANK
                        && !i_pending[b]
                        && !upd_in[b]
                        && !ev_busy[b]
                        && !tr_busy[b];
  end

  // A bank counts as cleared once the clear of the last word read before or
  // with the bank-done strobe is in its write cycle. It stops being cleared
  // when an update for it enters the engine, the only way its contents can
  // change.
  always_comb begin
    done_pend_nxt = done_pend_r | i_bank_done;
    cleared_nxt   = cleared_r;
    for (int b = 0; b < 2; b++) begin
      if (done_pend_nxt[b] && !rd_in[b]) begin
        cleared_nxt[b]   = 1'b1;
        done_pend_nxt[b] = 1'b0;
      end
      if (upd_in[b]) begin
        cleared_nxt[b]   = 1'b0;
        done_pend_nxt[b] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_pend_r <= '0;
      cleared_r   <= '1;
    end else begin
      if (o_init_done) begin
        done_pend_r <= done_pend_nxt;
        cleared_r   <= cleared_nxt;
      end
    end
  end

  assign o_cleared = o_init_done ? cleared_r : 2'b00;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // release state of the previous cycle
  logic [1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
    end else begin
      released_r <= o_released;
    end
  end

  initial begin
    assert (ENG_CH >= 1 && ENG_CH <= ENG_CH_MAX)
    else $fatal(1, "bk_hist: unsupported ENG_CH %0d", ENG_CH);
  end

  a_upd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid |-> int'(i_upd.ch) < ENG_CH && int'(i_upd.bin) < EV_BINS_PER_CH);

  a_tr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tr_valid |-> int'(i_tr.ch) < ENG_CH && int'(i_tr.bin) < TR_BINS_PER_CH);

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> int'(i_rd_ch) < ENG_CH && int'(i_rd_pair) < TR_PAIRS_PER_CH);

  // no backpressure, so nothing may arrive during the init sweep
  a_upd_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid || i_tr_valid |-> o_init_done);

  // the DSP reads only a released bank
  a_rd_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_released[i_rd_bank]);

  // no late update for a bank after it was released
  a_upd_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid && i_upd.bank != i_acq_bank |-> !released_r[i_upd.bank]);

  a_tr_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_tr_valid && i_tr.bank != i_acq_bank |-> !released_r[i_tr.bank]);

  // bank done only for a released bank, and no read after it
  a_done_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_done & ~o_released) == 2'b00);

  a_no_rd_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !done_pend_r[i_rd_bank]);
`endif

endmodule

// ============================================================================
// bk_ref_hist.sv : reference channel histogram in flops
// ============================================================================

module bk_ref_hist
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_acq_bank,

    input logic           i_upd_valid,
    input ref_upd_t       i_upd,
    input logic     [1:0] i_pending,

    output logic [1:0] o_released,
    input  logic [1:0] i_bank_done,
    output logic [1:0] o_cleared,

    input  logic                    i_rd_valid,
    input  logic                    i_rd_bank,
    input  logic   [REF_PAIR_W-1:0] i_rd_pair,
    output logic                    o_rd_valid,
    output count_t [           1:0] o_rd_hist
);

  // ==========================================================================
  // Counts
  // ==========================================================================

  count_t [           1:0][REF_BINS-1:0] count_r;

  // update stage
  logic                                  upd_valid_r;
  logic                                  upd_bank_r;
  logic   [ REF_BIN_W-1:0]               upd_bin_r;
  count_t                                upd_count;
  count_t                                upd_count_inc;

  // read stage
  logic                                  rd_valid_r;
  logic                                  rd_bank_r;
  logic   [REF_PAIR_W-1:0]               rd_pair_r;
  logic                                  out_valid_r;
  count_t [           1:0]               out_hist_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_valid_r <= 1'b0;
      rd_valid_r  <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      upd_valid_r <= i_upd_valid;
      rd_valid_r  <= i_rd_valid;
      out_valid_r <= rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    upd_bank_r <= i_upd.bank;
    upd_bin_r  <= i_upd.bin;
    rd_bank_r  <= i_rd_bank;
    rd_pair_r  <= i_rd_pair;
  end

  // The read, increment and write of an update share one cycle, so
  // back-to-back hits on one bin need no forwarding.
  assign upd_count     = count_r[upd_bank_r][upd_bin_r];
  assign upd_count_inc = (upd_count == count_t'(COUNT_MAX)) ? upd_count : upd_count + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      if (upd_valid_r) begin
        count_r[upd_bank_r][upd_bin_r] <= upd_count_inc;
      end
      if (rd_valid_r) begin
        count_r[rd_bank_r][{rd_pair_r, 1'b0}] <= '0;
        count_r[rd_bank_r][{rd_pair_r, 1'b1}] <= '0;
      end
    end
  end

  // read data two cycles after the request
  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      out_hist_r[0] <= count_r[rd_bank_r][{rd_pair_r, 1'b0}];
      out_hist_r[1] <= count_r[rd_bank_r][{rd_pair_r, 1'b1}];
    end
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd_hist  = out_hist_r;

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

    assign upd_in[b] = i_upd_valid && i_upd.bank == BANK;
    assign rd_in[b] = i_rd_valid && i_rd_bank == BANK;

    assign o_released[b] = i_acq_bank != BANK
                        && !i_pending[b]
                        && !upd_in[b]
                        && !(upd_valid_r && upd_bank_r == BANK);
  end

  // cleared once the last clear is in its write cycle, as in the engines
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
      done_pend_r <= done_pend_nxt;
      cleared_r   <= cleared_nxt;
    end
  end

  assign o_cleared = cleared_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int REF_PAIRS = REF_BINS / 2;

  // release state of the previous cycle
  logic [1:0] released_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      released_r <= '0;
    end else begin
      released_r <= o_released;
    end
  end

  a_upd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid |-> int'(i_upd.bin) < REF_BINS);

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> int'(i_rd_pair) < REF_PAIRS);

  a_rd_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> o_released[i_rd_bank]);

  a_upd_not_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid && i_upd.bank != i_acq_bank |-> !released_r[i_upd.bank]);

  // an update and a clear never meet in one bank
  a_clear_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(upd_valid_r && rd_valid_r && upd_bank_r == rd_bank_r));

  a_done_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_done & ~o_released) == 2'b00);

  a_no_rd_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> !done_pend_r[i_rd_bank]);
`endif

endmodule

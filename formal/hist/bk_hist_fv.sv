// ============================================================================
// bk_hist_fv.sv : lost-update check harness for the histogram memory
// ============================================================================

module bk_hist_fv #(
    parameter int DEPTH  = 4,
    parameter int BIN_W  = 2,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_upd_valid,
    input logic              i_upd_bank,
    input logic [ADDR_W-1:0] i_upd_addr,
    input logic              i_upd_odd,

    input logic              i_rd_valid,
    input logic              i_rd_bank,
    input logic [ADDR_W-1:0] i_rd_addr,

    // watched word, taken while in reset
    input logic              i_watch_bank,
    input logic [ADDR_W-1:0] i_watch_addr,

    output logic [1:0][BIN_W-1:0] o_rd_data,
    output logic [1:0]            o_busy,
    output logic                  o_init_done,
    output logic                  o_check,
    output logic [1:0][BIN_W-1:0] o_expect
);

  localparam logic [BIN_W-1:0] BIN_MAX = '1;

  // ==========================================================================
  // Design under check
  // ==========================================================================

  bk_hist_rmw #(
      .DEPTH (DEPTH),
      .BIN_W (BIN_W),
      .ADDR_W(ADDR_W)
  ) u_dut (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_upd_valid(i_upd_valid),
      .i_upd_bank (i_upd_bank),
      .i_upd_addr (i_upd_addr),
      .i_upd_odd  (i_upd_odd),
      .i_rd_valid (i_rd_valid),
      .i_rd_bank  (i_rd_bank),
      .i_rd_addr  (i_rd_addr),
      .o_rd_data  (o_rd_data),
      .o_busy     (o_busy),
      .o_init_done(o_init_done)
  );

  // ==========================================================================
  // Reference count of the watched word
  // ==========================================================================

  logic                         watch_bank_r;
  logic [ADDR_W-1:0]            watch_addr_r;
  logic [       1:0][BIN_W-1:0] shadow_r;
  logic [       1:0]            check_r;
  logic [       1:0][BIN_W-1:0] expect_r;
  logic [       1:0][BIN_W-1:0] expect_q_r;
  logic                         upd_hit;
  logic                         rd_hit;

  assign upd_hit = i_upd_valid && i_upd_bank == watch_bank_r && i_upd_addr == watch_addr_r;
  assign rd_hit  = i_rd_valid && i_rd_bank == watch_bank_r && i_rd_addr == watch_addr_r;

  // The init sweep clears the word, each accepted update adds one with
  // saturation and each read clears it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watch_bank_r <= i_watch_bank;
      watch_addr_r <= i_watch_addr;
      shadow_r     <= '0;
      check_r      <= '0;
    end else begin
      check_r <= {check_r[0], rd_hit};
      if (rd_hit) begin
        shadow_r <= '0;
      end else if (upd_hit && shadow_r[i_upd_odd] != BIN_MAX) begin
        shadow_r[i_upd_odd] <= shadow_r[i_upd_odd] + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    expect_r   <= shadow_r;
    expect_q_r <= expect_r;
  end

  assign o_check  = check_r[1];
  assign o_expect = expect_q_r;

  // ==========================================================================
  // Environment and property
  // ==========================================================================

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Reads go to a bank with nothing in flight, as released banks do in the
  // engine, and nothing arrives during the init sweep.
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (!o_init_done) begin
      assume (!i_upd_valid && !i_rd_valid);
    end
    if (i_rd_valid) begin
      assume (!o_busy[i_rd_bank]);
      assume (!(i_upd_valid && i_upd_bank == i_rd_bank));
    end
    assume (int'(i_upd_addr) < DEPTH && int'(i_rd_addr) < DEPTH && int'(i_watch_addr) < DEPTH);
  end

  always_ff @(posedge i_clk) begin
    if (started_r && i_rst_n && o_check) begin
      assert (o_rd_data == o_expect);
    end
  end
`else
  a_no_lost_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_check |-> o_rd_data == o_expect);
`endif

endmodule

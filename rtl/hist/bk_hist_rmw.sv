// ============================================================================
// bk_hist_rmw.sv : banked read-modify-write histogram memory
// ============================================================================

module bk_hist_rmw
  import bk_pkg::*;
#(
    parameter int DEPTH  = 8192,
    parameter int BIN_W  = COUNT_W,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    // updates, one per cycle
    input logic              i_upd_valid,
    input logic              i_upd_bank,
    input logic [ADDR_W-1:0] i_upd_addr,
    input logic              i_upd_odd,

    // read and clear, data two cycles after the request
    input  logic                         i_rd_valid,
    input  logic                         i_rd_bank,
    input  logic [ADDR_W-1:0]            i_rd_addr,
    output logic [       1:0][BIN_W-1:0] o_rd_data,

    // bank state
    output logic [1:0] o_busy,
    output logic       o_init_done
);

  localparam int WORD_W = 2 * BIN_W;
  localparam logic [BIN_W-1:0] BIN_MAX = '1;
  localparam logic [ADDR_W-1:0] LAST_ADDR = ADDR_W'(DEPTH - 1);

  typedef logic [1:0][BIN_W-1:0] word_t;

  // ==========================================================================
  // Init sweep
  // ==========================================================================

  logic              init_done_r;
  logic [ADDR_W-1:0] init_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_addr_r <= '0;
    end else if (!init_done_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == LAST_ADDR) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ==========================================================================
  // Update pipeline
  // ==========================================================================

  // S1 read, S2 increment, S3 write, S4 last written word
  logic                           s1_valid_r;
  logic                           s1_bank_r;
  logic  [ADDR_W-1:0]             s1_addr_r;
  logic                           s1_odd_r;

  logic                           s2_valid_r;
  logic                           s2_bank_r;
  logic  [ADDR_W-1:0]             s2_addr_r;
  logic                           s2_odd_r;
  logic                           s2_fwd_new_r;
  logic                           s2_fwd_old_r;

  logic                           s3_valid_r;
  logic                           s3_bank_r;
  logic  [ADDR_W-1:0]             s3_addr_r;
  word_t                          s3_word_r;

  word_t                          s4_word_r;

  logic                           s1_hit_new;
  logic                           s1_hit_old;
  logic  [       1:0][WORD_W-1:0] ram_a_rdata;
  word_t                          s2_base;
  logic  [ BIN_W-1:0]             s2_count;
  logic  [ BIN_W-1:0]             s2_count_inc;
  word_t                          s2_word;

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_upd_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
    end
  end

  // Compare the word being read against the two older updates whose writes
  // have not reached the RAM in time, so S2 only selects.
  assign s1_hit_new = s2_valid_r && s2_bank_r == s1_bank_r && s2_addr_r == s1_addr_r;
  assign s1_hit_old = s3_valid_r && s3_bank_r == s1_bank_r && s3_addr_r == s1_addr_r;

  // forwarding select and saturating increment
  always_comb begin
    if (s2_fwd_new_r) begin
      s2_base = s3_word_r;
    end else if (s2_fwd_old_r) begin
      s2_base = s4_word_r;
    end else begin
      s2_base = word_t'(ram_a_rdata[s2_bank_r]);
    end

    s2_count          = s2_base[s2_odd_r];
    s2_count_inc      = (s2_count == BIN_MAX) ? BIN_MAX : s2_count + 1'b1;

    s2_word           = s2_base;
    s2_word[s2_odd_r] = s2_count_inc;
  end

  // datapath
  always_ff @(posedge i_clk) begin
    s1_bank_r    <= i_upd_bank;
    s1_addr_r    <= i_upd_addr;
    s1_odd_r     <= i_upd_odd;

    s2_bank_r    <= s1_bank_r;
    s2_addr_r    <= s1_addr_r;
    s2_odd_r     <= s1_odd_r;
    s2_fwd_new_r <= s1_hit_new;
    s2_fwd_old_r <= s1_hit_old;

    s3_bank_r    <= s2_bank_r;
    s3_addr_r    <= s2_addr_r;
    s3_word_r    <= s2_word;

    s4_word_r    <= s3_word_r;
  end

  // ==========================================================================
  // Read and clear
  // ==========================================================================

  logic               clr_valid_r;
  logic               clr_bank_r;
  logic  [ADDR_W-1:0] clr_addr_r;
  logic               clr_hit_r;
  word_t              rd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clr_valid_r <= 1'b0;
    end else begin
      clr_valid_r <= i_rd_valid;
    end
  end

  // A word read again in the cycle of its own clear reads zero, because the
  // RAM still returns the word from before the clear.
  always_ff @(posedge i_clk) begin
    clr_bank_r <= i_rd_bank;
    clr_addr_r <= i_rd_addr;
    clr_hit_r  <= clr_valid_r && clr_bank_r == i_rd_bank && clr_addr_r == i_rd_addr;
    if (clr_valid_r && !clr_hit_r) begin
      rd_data_r <= word_t'(ram_a_rdata[clr_bank_r]);
    end else begin
      rd_data_r <= '0;
    end
  end

  assign o_rd_data = rd_data_r;

  // ==========================================================================
  // Banks
  // ==========================================================================

  // Port A carries the update read or the reader, port B the update write,
  // the clear or the init sweep. The bank of the operation picks the macro.
  for (genvar b = 0; b < 2; b++) begin : g_bank
    localparam logic BANK = (b == 1);

    logic              upd_rd;
    logic              dsp_rd;
    logic              upd_wr;
    logic              clr_wr;
    logic              a_en;
    logic [ADDR_W-1:0] a_addr;
    logic              b_en;
    logic [ADDR_W-1:0] b_addr;
    logic [WORD_W-1:0] b_wdata;
    // port B only writes
    /* verilator lint_off UNUSEDSIGNAL */
    logic [WORD_W-1:0] b_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign upd_rd  = s1_valid_r && s1_bank_r == BANK;
    assign dsp_rd  = i_rd_valid && i_rd_bank == BANK;
    assign upd_wr  = s3_valid_r && s3_bank_r == BANK;
    assign clr_wr  = clr_valid_r && clr_bank_r == BANK;

    assign a_en    = upd_rd || dsp_rd;
    assign a_addr  = dsp_rd ? i_rd_addr : s1_addr_r;
    assign b_en    = !init_done_r || upd_wr || clr_wr;
    assign b_addr  = !init_done_r ? init_addr_r : upd_wr ? s3_addr_r : clr_addr_r;
    assign b_wdata = upd_wr ? WORD_W'(s3_word_r) : '0;

    bk_ram_2p #(
        .DEPTH (DEPTH),
        .WIDTH (WORD_W),
        .ADDR_W(ADDR_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_a_en   (a_en),
        .i_a_we   (1'b0),
        .i_a_addr (a_addr),
        .i_a_wdata('0),
        .o_a_rdata(ram_a_rdata[b]),
        .i_b_en   (b_en),
        .i_b_we   (1'b1),
        .i_b_addr (b_addr),
        .i_b_wdata(b_wdata),
        .o_b_rdata(b_rdata)
    );

    assign o_busy[b] = (s1_valid_r && s1_bank_r == BANK)
                    || (s2_valid_r && s2_bank_r == BANK)
                    || (s3_valid_r && s3_bank_r == BANK);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_upd_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_upd_valid |-> init_done_r);

  a_rd_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> init_done_r);

  a_upd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_upd_valid |-> int'(i_upd_addr) < DEPTH);

  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> int'(i_rd_addr) < DEPTH);

  // the reader and the update pipeline never share a bank
  a_port_a_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s1_valid_r && i_rd_valid && s1_bank_r == i_rd_bank));

  a_port_b_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(s3_valid_r && clr_valid_r && s3_bank_r == clr_bank_r));

  // forwarding source still holds the compared word
  a_fwd_new_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && s2_fwd_new_r |->
      s3_valid_r && s3_bank_r == s2_bank_r && s3_addr_r == s2_addr_r);
`endif

endmodule

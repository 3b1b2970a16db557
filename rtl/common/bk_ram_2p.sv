// ============================================================================
// bk_ram_2p.sv : two-port RAM wrapper
// ============================================================================

module bk_ram_2p #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 24,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,

    input  logic              i_a_en,
    input  logic              i_a_we,
    input  logic [ADDR_W-1:0] i_a_addr,
    input  logic [ WIDTH-1:0] i_a_wdata,
    output logic [ WIDTH-1:0] o_a_rdata,

    input  logic              i_b_en,
    input  logic              i_b_we,
    input  logic [ADDR_W-1:0] i_b_addr,
    input  logic [ WIDTH-1:0] i_b_wdata,
    output logic [ WIDTH-1:0] o_b_rdata
);

`ifdef BK_SG13G2_MACROS

  // ==========================================================================
  // IHP SG13G2 two-port macro tiling
  // ==========================================================================

  // The design uses two macro sizes, so only these are mapped.
  localparam int MACRO_W = 32;
  localparam int MACRO_D = (DEPTH > 512) ? 1024 : 512;
  localparam int MACRO_AW = $clog2(MACRO_D);
  localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int ROW_W = (ROWS > 1) ? ADDR_W - MACRO_AW : 1;
  localparam int PAD_W = COLS * MACRO_W;

  logic [MACRO_AW-1:0]                           a_maddr;
  logic [MACRO_AW-1:0]                           b_maddr;
  logic [   ROW_W-1:0]                           a_row;
  logic [   ROW_W-1:0]                           b_row;
  logic [   ROW_W-1:0]                           a_row_r;
  logic [   ROW_W-1:0]                           b_row_r;
  logic [    ROWS-1:0]                           a_men;
  logic [    ROWS-1:0]                           b_men;
  logic                                          a_wen;
  logic                                          a_ren;
  logic                                          b_wen;
  logic                                          b_ren;
  logic [    COLS-1:0][MACRO_W-1:0]              a_mdin;
  logic [    COLS-1:0][MACRO_W-1:0]              b_mdin;
  logic [    COLS-1:0][MACRO_W-1:0]              mask;
  logic [    ROWS-1:0][   COLS-1:0][MACRO_W-1:0] a_mdout;
  logic [    ROWS-1:0][   COLS-1:0][MACRO_W-1:0] b_mdout;
  // pad bits above WIDTH are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   PAD_W-1:0]                           a_rdata_pad;
  logic [   PAD_W-1:0]                           b_rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  // address split
  assign a_maddr = MACRO_AW'(i_a_addr);
  assign b_maddr = MACRO_AW'(i_b_addr);

  if (ROWS > 1) begin : g_rows
    assign a_row = i_a_addr[ADDR_W-1:MACRO_AW];
    assign b_row = i_b_addr[ADDR_W-1:MACRO_AW];
  end else begin : g_one_row
    assign a_row = '0;
    assign b_row = '0;
  end

  // row enables, write mask and data
  for (genvar r = 0; r < ROWS; r++) begin : g_men
    assign a_men[r] = i_a_en && (a_row == ROW_W'(r));
    assign b_men[r] = i_b_en && (b_row == ROW_W'(r));
  end

  assign a_wen  = i_a_we;
  assign a_ren  = !i_a_we;
  assign b_wen  = i_b_we;
  assign b_ren  = !i_b_we;
  assign a_mdin = PAD_W'(i_a_wdata);
  assign b_mdin = PAD_W'(i_b_wdata);
  assign mask   = PAD_W'({WIDTH{1'b1}});

  // read row select, kept until the next read
  always_ff @(posedge i_clk) begin
    if (i_a_en && !i_a_we) begin
      a_row_r <= a_row;
    end
    if (i_b_en && !i_b_we) begin
      b_row_r <= b_row;
    end
  end

  assign a_rdata_pad = a_mdout[a_row_r];
  assign b_rdata_pad = b_mdout[b_row_r];
  assign o_a_rdata   = a_rdata_pad[WIDTH-1:0];
  assign o_b_rdata   = b_rdata_pad[WIDTH-1:0];

  // macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (MACRO_D == 1024 && MACRO_W == 32) begin : g_1024x32
        RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (i_clk),
            .A_MEN      (a_men[r]),
            .A_WEN      (a_wen),
            .A_REN      (a_ren),
            .A_ADDR     (a_maddr),
            .A_DIN      (a_mdin[c]),
            .A_DLY      (1'b1),
            .A_DOUT     (a_mdout[r][c]),
            .A_BM       (mask[c]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (i_clk),
            .B_MEN      (b_men[r]),
            .B_WEN      (b_wen),
            .B_REN      (b_ren),
            .B_ADDR     (b_maddr),
            .B_DIN      (b_mdin[c]),
            .B_DLY      (1'b1),
            .B_DOUT     (b_mdout[r][c]),
            .B_BM       (mask[c]),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end else if (MACRO_D == 512 && MACRO_W == 32) begin : g_512x32
        RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
            .A_CLK      (i_clk),
            .A_MEN      (a_men[r]),
            .A_WEN      (a_wen),
            .A_REN      (a_ren),
            .A_ADDR     (a_maddr),
            .A_DIN      (a_mdin[c]),
            .A_DLY      (1'b1),
            .A_DOUT     (a_mdout[r][c]),
            .A_BM       (mask[c]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0),
            .B_CLK      (i_clk),
            .B_MEN      (b_men[r]),
            .B_WEN      (b_wen),
            .B_REN      (b_ren),
            .B_ADDR     (b_maddr),
            .B_DIN      (b_mdin[c]),
            .B_DLY      (1'b1),
            .B_DOUT     (b_mdout[r][c]),
            .B_BM       (mask[c]),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR('0),
            .B_BIST_DIN ('0),
            .B_BIST_BM  ('0)
        );
      end else begin : g_unsupported
        $error("bk_ram_2p: no macro for %0d x %0d", MACRO_D, MACRO_W);
      end
    end
  end

`else

  // ==========================================================================
  // Behavioural model
  // ==========================================================================

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] a_rdata_r;
  logic [WIDTH-1:0] b_rdata_r;

  // writes
  always_ff @(posedge i_clk) begin
    if (i_a_en && i_a_we) begin
      mem[i_a_addr] <= i_a_wdata;
    end
    if (i_b_en && i_b_we) begin
      mem[i_b_addr] <= i_b_wdata;
    end
  end

  // reads return the word before any write of this cycle
  always_ff @(posedge i_clk) begin
    if (i_a_en && !i_a_we) begin
      a_rdata_r <= mem[i_a_addr];
    end
    if (i_b_en && !i_b_we) begin
      b_rdata_r <= mem[i_b_addr];
    end
  end

  assign o_a_rdata = a_rdata_r;
  assign o_b_rdata = b_rdata_r;

`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The wrapper has no reset, so the checks start two clocks into the
  // simulation, after the owner's reset has settled its port controls.
  logic checks_on;

  initial begin
    checks_on = 1'b0;
    repeat (2) @(posedge i_clk);
    checks_on = 1'b1;
  end

  a_one_writer :
  assert property (@(posedge i_clk) disable iff (!checks_on)
    !(i_a_en && i_a_we && i_b_en && i_b_we && i_a_addr == i_b_addr));

  a_a_addr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_a_en |-> int'(i_a_addr) < DEPTH);

  a_b_addr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_b_en |-> int'(i_b_addr) < DEPTH);
`endif

endmodule

// ============================================================================
// bk_ram_1p.sv : single-port RAM wrapper
// ============================================================================

module bk_ram_1p #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

`ifdef BK_SG13G2_MACROS

  // ==========================================================================
  // IHP SG13G2 single-port macro tiling
  // ==========================================================================

  // Two macro shapes cover narrow deep and wide shallow memories.
  localparam int MACRO_W = (WIDTH > 32) ? 64 : 32;
  localparam int MACRO_D = (WIDTH > 32) ? 512 : 1024;
  localparam int MACRO_AW = $clog2(MACRO_D);
  localparam int ROWS = (DEPTH + MACRO_D - 1) / MACRO_D;
  localparam int COLS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam int ROW_W = (ROWS > 1) ? ADDR_W - MACRO_AW : 1;
  localparam int PAD_W = COLS * MACRO_W;

  logic [MACRO_AW-1:0]                           maddr;
  logic [   ROW_W-1:0]                           row;
  logic [   ROW_W-1:0]                           row_r;
  logic [    ROWS-1:0]                           men;
  logic                                          wen;
  logic                                          ren;
  logic [    COLS-1:0][MACRO_W-1:0]              mdin;
  logic [    COLS-1:0][MACRO_W-1:0]              mask;
  logic [    ROWS-1:0][   COLS-1:0][MACRO_W-1:0] mdout;
  // pad bits above WIDTH are not read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   PAD_W-1:0]                           rdata_pad;
  /* verilator lint_on UNUSEDSIGNAL */

  // address split
  assign maddr = MACRO_AW'(i_addr);

  if (ROWS > 1) begin : g_rows
    assign row = i_addr[ADDR_W-1:MACRO_AW];
  end else begin : g_one_row
    assign row = '0;
  end

  // row enables, write mask and data
  for (genvar r = 0; r < ROWS; r++) begin : g_men
    assign men[r] = i_en && (row == ROW_W'(r));
  end

  assign wen  = i_we;
  assign ren  = !i_we;
  assign mdin = PAD_W'(i_wdata);
  assign mask = PAD_W'({WIDTH{1'b1}});

  // read row select, kept until the next read
  always_ff @(posedge i_clk) begin
    if (i_en && !i_we) begin
      row_r <= row;
    end
  end

  assign rdata_pad = mdout[row_r];
  assign o_rdata   = rdata_pad[WIDTH-1:0];

  // macro array
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (MACRO_D == 1024 && MACRO_W == 32) begin : g_1024x32
        RM_IHPSG13_1P_1024x32_c2_bm_bist u_macro (
            .A_CLK      (i_clk),
            .A_MEN      (men[r]),
            .A_WEN      (wen),
            .A_REN      (ren),
            .A_ADDR     (maddr),
            .A_DIN      (mdin[c]),
            .A_DLY      (1'b1),
            .A_DOUT     (mdout[r][c]),
            .A_BM       (mask[c]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else if (MACRO_D == 512 && MACRO_W == 64) begin : g_512x64
        RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
            .A_CLK      (i_clk),
            .A_MEN      (men[r]),
            .A_WEN      (wen),
            .A_REN      (ren),
            .A_ADDR     (maddr),
            .A_DIN      (mdin[c]),
            .A_DLY      (1'b1),
            .A_DOUT     (mdout[r][c]),
            .A_BM       (mask[c]),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR('0),
            .A_BIST_DIN ('0),
            .A_BIST_BM  ('0)
        );
      end else begin : g_unsupported
        $error("bk_ram_1p: no macro for %0d x %0d", MACRO_D, MACRO_W);
      end
    end
  end

`else

  // ==========================================================================
  // Behavioural model
  // ==========================================================================

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      rdata_r <= mem[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The wrapper has no reset, so the check starts two clocks into the
  // simulation, after the owner's reset has settled its port controls.
  logic checks_on;

  initial begin
    checks_on = 1'b0;
    repeat (2) @(posedge i_clk);
    checks_on = 1'b1;
  end

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_en |-> int'(i_addr) < DEPTH);
`endif

endmodule

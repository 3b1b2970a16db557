// ============================================================================
// tb_gls_reset.sv : netlist reset from unknown state, Icarus
// ============================================================================

`timescale 1ns / 1ps

module tb_gls_reset;

  localparam int NUM_CH = 8;
  localparam int TS_W = 16;
  localparam int COL_W = 6;
  localparam int REG_ADDR_W = 12;
  localparam int RESET_CYCLES = 16;
  localparam int CHECK_FROM = 2;
  localparam int RUN_CYCLES = 400;

  localparam logic [REG_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] ADDR_DITHER = 12'h018;
  localparam logic [31:0] RESET_ID = 32'h424B_0100;
  localparam logic [31:0] RESET_DITHER = 32'h0001_0000;

  logic                   clk;
  logic                   rst_n;
  logic [     NUM_CH-1:0] tdc_valid;
  logic [NUM_CH*TS_W-1:0] tdc_time;
  logic                   ref_valid;
  logic [       TS_W-1:0] ref_time;
  logic                   laser_trig;
  logic [      COL_W-1:0] column;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic [ REG_ADDR_W-1:0] paddr;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   tvalid;
  logic                   tready;
  logic [           63:0] tdata;
  logic                   tlast;
  logic                   irq;

  int                     errors;
  int                     checks;

  bk_dtof_sensor u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tdc_valid  (tdc_valid),
      .i_tdc_time   (tdc_time),
      .i_ref_valid  (ref_valid),
      .i_ref_time   (ref_time),
      .o_laser_trig (laser_trig),
      .o_column     (column),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_prdata     (prdata),
      .o_pready     (pready),
      .o_pslverr    (pslverr),
      .o_axis_tvalid(tvalid),
      .i_axis_tready(tready),
      .o_axis_tdata (tdata),
      .o_axis_tlast (tlast),
      .o_irq        (irq)
  );

  // clock
  initial begin
    clk = 1'b0;
    forever #7.8125 clk = ~clk;
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic expect_known(input string phase, input int cycle);
    logic [6:0] control;
    control = {laser_trig, pready, pslverr, tvalid, tlast, irq, ^column};
    checks++;
    if ($isunknown(control)) begin
      errors++;
      if (errors <= 20) begin
        $display(
            "FAIL %s cycle %0d: trig %b ready %b slverr %b tvalid %b tlast %b irq %b column %b",
            phase, cycle, laser_trig, pready, pslverr, tvalid, tlast, irq, column);
      end
    end
  endtask

  task automatic expect_value(input string what, input logic [31:0] seen, input logic [31:0] want);
    checks++;
    if (seen !== want) begin
      errors++;
      $display("FAIL %s: 0x%08h, expected 0x%08h", what, seen, want);
    end
  endtask

  task automatic apb_read(input logic [REG_ADDR_W-1:0] address, input logic [31:0] want,
                          input string name);
    @(negedge clk);
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = address;
    @(negedge clk);
    penable = 1'b1;
    #1;
    expect_value({name, " ready"}, {31'd0, pready}, 32'd1);
    expect_value({name, " error"}, {31'd0, pslverr}, 32'd0);
    expect_value({name, " data"}, prdata, want);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    errors    = 0;
    checks    = 0;
    rst_n     = 1'b0;
    tdc_valid = '0;
    tdc_time  = '0;
    ref_valid = 1'b0;
    ref_time  = '0;
    psel      = 1'b0;
    penable   = 1'b0;
    pwrite    = 1'b0;
    paddr     = '0;
    pwdata    = '0;
    pstrb     = '0;
    pprot     = '0;
    tready    = 1'b1;

    // reset from unknown flop state
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle >= CHECK_FROM) begin
        expect_known("reset", cycle);
        expect_value("ready in reset", {31'd0, pready}, 32'd0);
      end
    end
    rst_n = 1'b1;

    // idle run after reset
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      expect_known("run", cycle);
    end

    // first register reads
    apb_read(ADDR_ID, RESET_ID, "ID");
    apb_read(ADDR_DITHER, RESET_DITHER, "DITHER");
    for (int cycle = 0; cycle < 16; cycle++) begin
      @(negedge clk);
      expect_known("after reads", cycle);
    end

    if (errors == 0) begin
      $display("GLS RESET PASS, %0d checks", checks);
    end else begin
      $display("GLS RESET FAIL, %0d of %0d checks failed", errors, checks);
    end
    $finish;
  end

endmodule

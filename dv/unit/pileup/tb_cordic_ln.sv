// ============================================================================
// tb_cordic_ln.sv : exhaustive operand sweep of the log lane
// ============================================================================

module tb_cordic_ln
  import bk_pkg::*;
  import bk_pileup_pkg::*;
(
    input  logic i_start,
    output logic o_done
);

  localparam int LANES = 8;
  localparam int TAG_W = 2 * MANT_W + 1;

  // ==========================================================================
  // Expected values
  // ==========================================================================

  // File j holds, for lane j in output order, the pair and its bit-exact
  // lambda as three big-endian 16-bit words, written by the Python model.
  int   expected_file[LANES];
  logic loaded;

  initial begin
    loaded = 1'b0;
    wait (i_start);
    for (int j = 0; j < LANES; j++) begin
      expected_file[j] = $fopen($sformatf("cordic_expected_%0d.bin", j), "rb");
    end
    loaded = 1'b1;
  end

  // ==========================================================================
  // Clock, reset and stall pattern
  // ==========================================================================

  logic        clk;
  logic        rst_n;
  logic        enable;
  logic [15:0] lfsr_r;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    wait (loaded);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
  end

  // enable low in about one cycle of eight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_r <= 16'hACE1;
    end else begin
      lfsr_r <= {lfsr_r[14:0], lfsr_r[15] ^ lfsr_r[13] ^ lfsr_r[12] ^ lfsr_r[10]};
    end
  end

  assign enable = (lfsr_r[2:0] != 3'd0);

  // ==========================================================================
  // Lanes
  // ==========================================================================

  // Lane j sweeps rest = 1..live for every live = j + 1 + LANES * n. The
  // pair rest = live runs twice, first with the zero bypass set.
  logic    [LANES-1:0] feeding;
  logic    [LANES-1:0] out_valid;
  lambda_t             out_lambda[LANES];
  logic    [TAG_W-1:0] out_tag   [LANES];

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    mant_t live_r;
    mant_t rest_r;
    logic  feed_r;
    logic  again_r;
    logic  zero;

    assign zero       = (rest_r == live_r) && !again_r;
    assign feeding[j] = feed_r;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        live_r  <= mant_t'(j + 1);
        rest_r  <= mant_t'(1);
        feed_r  <= 1'b1;
        again_r <= 1'b0;
      end else if (enable && feed_r) begin
        if (zero) begin
          again_r <= 1'b1;
        end else if (rest_r == live_r) begin
          again_r <= 1'b0;
          rest_r  <= mant_t'(1);
          if (int'(live_r) + LANES > COUNT_MAX) begin
            feed_r <= 1'b0;
          end else begin
            live_r <= live_r + mant_t'(LANES);
          end
        end else begin
          rest_r <= rest_r + 1'b1;
        end
      end
    end

    bk_cordic_ln #(
        .TAG_W(TAG_W)
    ) u_lane (
        .i_clk   (clk),
        .i_rst_n (rst_n),
        .i_enable(enable),
        .i_valid (feed_r),
        .i_live  (live_r),
        .i_rest  (rest_r),
        .i_zero  (zero),
        .i_tag   ({zero, live_r, rest_r}),
        .o_valid (out_valid[j]),
        .o_lambda(out_lambda[j]),
        .o_tag   (out_tag[j])
    );
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  // Results are read by hierarchy, because integer output ports of this
  // top level crashed the simulator at exit under cocotb.
  /* verilator lint_off UNUSEDSIGNAL */
  real         max_error;
  int unsigned results;
  int unsigned mismatches;
  int unsigned order_errors;
  int unsigned bypass_errors;
  int unsigned max_error_ppm;
  int unsigned worst_live;
  int unsigned worst_rest;
  int unsigned first_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    o_done         = 1'b0;
    results        = 0;
    mismatches     = 0;
    order_errors   = 0;
    bypass_errors  = 0;
    worst_live     = 0;
    worst_rest     = 0;
    first_mismatch = 0;
    max_error      = 0.0;
  end

  // The scoreboard counts with blocking updates, several per cycle.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n && enable) begin
      for (int j = 0; j < LANES; j++) begin
        if (out_valid[j]) begin
          int unsigned        live;
          int unsigned        rest;
          logic        [47:0] expected;
          real                error;
          live = 32'(out_tag[j][TAG_W-2:MANT_W]);
          rest = 32'(out_tag[j][MANT_W-1:0]);
          if (out_tag[j][TAG_W-1]) begin
            if (out_lambda[j] != '0) bypass_errors = bypass_errors + 1;
          end else begin
            void'($fread(expected, expected_file[j]));
            results = results + 1;
            if (expected[47:32] != 16'(live) || expected[31:16] != 16'(rest)) begin
              order_errors = order_errors + 1;
            end
            if ($unsigned(out_lambda[j]) != expected[15:0]) begin
              if (mismatches == 0) first_mismatch = live * 4096 + rest;
              mismatches = mismatches + 1;
            end
            error = real'(out_lambda[j]) - 2048.0 * $ln(real'(live) / real'(rest));
            if (error < 0.0) error = -error;
            if (error > max_error) begin
              max_error  = error;
              worst_live = live;
              worst_rest = rest;
            end
          end
        end
      end
    end
    if (rst_n && feeding == '0 && out_valid == '0 && !o_done) begin
      max_error_ppm = $unsigned(int'(max_error * 1.0e6));
      for (int j = 0; j < LANES; j++) $fclose(expected_file[j]);
      o_done <= 1'b1;
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule

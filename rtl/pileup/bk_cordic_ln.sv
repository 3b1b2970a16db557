// ============================================================================
// bk_cordic_ln.sv : pipelined hyperbolic CORDIC log ratio
// ============================================================================

module bk_cordic_ln
  import bk_pkg::*;
  import bk_pileup_pkg::*;
#(
    parameter int TAG_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    input logic              i_valid,
    input mant_t             i_live,
    input mant_t             i_rest,
    input logic              i_zero,
    input logic  [TAG_W-1:0] i_tag,

    output logic                o_valid,
    output lambda_t             o_lambda,
    output logic    [TAG_W-1:0] o_tag
);

  // ==========================================================================
  // Leading one
  // ==========================================================================

  function automatic exp_t lead_one(input mant_t value);
    exp_t position;
    position = '0;
    for (int bit_index = 0; bit_index < MANT_W; bit_index++) begin
      if (value[bit_index]) position = exp_t'(bit_index);
    end
    return position;
  endfunction

  // ==========================================================================
  // Normalization
  // ==========================================================================

  exp_t  live_exp;
  exp_t  rest_exp;
  logic  norm_valid_r;
  logic  norm_zero_r;
  exp_t  norm_scale_r;
  mant_t norm_live_r;
  mant_t norm_rest_r;

  assign live_exp = lead_one(i_live);
  assign rest_exp = lead_one(i_rest);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      norm_valid_r <= 1'b0;
    end else if (i_enable) begin
      norm_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      norm_zero_r  <= i_zero;
      norm_scale_r <= live_exp - rest_exp;
      norm_live_r  <= i_live << (MANT_TOP - live_exp);
      norm_rest_r  <= i_rest << (MANT_TOP - rest_exp);
    end
  end

  // ==========================================================================
  // Seed
  // ==========================================================================

  logic                      valid_r   [CORDIC_ITER+1];
  cordic_vector_t            stage_r   [CORDIC_ITER+1];
  logic           [MANT_W:0] mant_sum;
  logic signed    [MANT_W:0] mant_diff;
  cordic_vector_t            seed;

  assign mant_sum  = {1'b0, norm_live_r} + {1'b0, norm_rest_r};
  assign mant_diff = $signed({1'b0, norm_live_r}) - $signed({1'b0, norm_rest_r});

  always_comb begin
    seed.zero  = norm_zero_r;
    seed.scale = norm_scale_r;
    seed.x     = cordic_x_t'(mant_sum) << SEED_SHIFT;
    seed.y     = cordic_y_t'(mant_diff) <<< SEED_SHIFT;
    seed.z     = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else if (i_enable) begin
      valid_r[0] <= norm_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      stage_r[0] <= seed;
    end
  end

  // ==========================================================================
  // Hyperbolic vectoring iterations
  // ==========================================================================

  for (genvar k = 0; k < CORDIC_ITER; k++) begin : g_iter
    localparam int SHIFT = cordic_shift(k);
    localparam cordic_z_t ANGLE = cordic_z_t'(cordic_angle(SHIFT));

    cordic_vector_t current;
    cordic_vector_t next;
    cordic_x_t y_shifted;
    cordic_y_t x_shifted;

    assign current   = stage_r[k];
    assign y_shifted = cordic_x_t'(current.y >>> SHIFT);
    assign x_shifted = cordic_y_t'({1'b0, current.x >> SHIFT});

    always_comb begin
      next = current;
      if (!current.y[CORDIC_Y_W-1]) begin
        next.x = current.x - y_shifted;
        next.y = current.y - x_shifted;
        next.z = current.z + ANGLE;
      end else begin
        next.x = current.x + y_shifted;
        next.y = current.y + x_shifted;
        next.z = current.z - ANGLE;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[k+1] <= 1'b0;
      end else if (i_enable) begin
        valid_r[k+1] <= valid_r[k];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_enable) begin
        stage_r[k+1] <= next;
      end
    end
  end

  // ==========================================================================
  // Exponent term and rounding
  // ==========================================================================

  // the residual y of the last iteration is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  cordic_vector_t last_stage;
  /* verilator lint_on UNUSEDSIGNAL */
  cordic_sum_t    scale_term;
  cordic_sum_t    sum;
  logic           out_valid_r;
  lambda_t        out_lambda_r;

  assign last_stage = stage_r[CORDIC_ITER];

  // constant table of (a - b) ln 2, with the rounding half folded in
  always_comb begin
    scale_term = cordic_sum_t'(1 << (ROUND_SHIFT - 1));
    for (int scale = 1; scale < MANT_W; scale++) begin
      if (last_stage.scale == exp_t'(scale)) begin
        scale_term = cordic_sum_t'(scale * LN2_Q17 + (1 << (ROUND_SHIFT - 1)));
      end
    end
    sum = scale_term + cordic_sum_t'(last_stage.z);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (i_enable) begin
      out_valid_r <= valid_r[CORDIC_ITER];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      out_lambda_r <= last_stage.zero ? lambda_t'(0) : lambda_t'(sum >>> ROUND_SHIFT);
    end
  end

  assign o_valid  = out_valid_r;
  assign o_lambda = out_lambda_r;

  // ==========================================================================
  // Tag delay
  // ==========================================================================

  logic [TAG_W-1:0] tag_r[CORDIC_LATENCY];

  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      tag_r[0] <= i_tag;
      for (int index = 1; index < CORDIC_LATENCY; index++) begin
        tag_r[index] <= tag_r[index-1];
      end
    end
  end

  assign o_tag = tag_r[CORDIC_LATENCY-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  operands_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_enable && i_valid && !i_zero |-> i_rest != '0 && i_rest <= i_live)
  else $error("log operands out of range");

  lambda_not_negative :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !o_lambda[LAMBDA_W-1])
  else $error("negative log ratio");

  x_stays_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r[CORDIC_ITER] && !last_stage.zero |-> last_stage.x > cordic_x_t'(1 << CORDIC_FRAC))
  else $error("CORDIC x out of range");
`endif

endmodule

// ============================================================================
// bk_mac_array.sv : folded multiply-accumulate array
// ============================================================================

module bk_mac_array
  import bk_pkg::*;
  import bk_mac_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // client beat, no backpressure
    input logic                                 i_valid,
    input mac_ctl_t                             i_ctl,
    input logic signed [LANES-1:0][MAC_A_W-1:0] i_a,
    input logic signed [LANES-1:0][MAC_A_W-1:0] i_b,

    // results, MAC_LAT cycles after the beat with last
    output logic        [MAC_HALVES-1:0]                o_valid,
    output logic        [ MAC_TAG_W-1:0]                o_tag,
    output logic signed [     LANES-1:0][MAC_ACC_W-1:0] o_lane,
    output logic signed [MAC_HALVES-1:0][MAC_SUM_W-1:0] o_sum
);

  localparam int HALF = LANES / 2;
  localparam int LEVELS = $clog2(HALF);
  localparam int LEVELS_A = (LEVELS < 2) ? LEVELS : 2;
  localparam int NODES_A = HALF >> LEVELS_A;
  localparam int SUM_GUARD = $clog2(TAPS);

  // 16 products of 2^30 fill the lane guard bits exactly, and 16 lanes of
  // such accumulators fit the half sum.
  if ((LANES < 2) || (LANES > 32) || ((LANES & (LANES - 1)) != 0)) begin : g_lanes_check
    $error("LANES must be a power of two from 2 to 32");
  end
  if ((MAC_ACC_W != MAC_P_W + MAC_GUARD) || (MAC_SUM_W < MAC_ACC_W + SUM_GUARD)) begin : g_width_check
    $error("MAC accumulator widths too narrow for 16 products per output");
  end

  typedef logic signed [MAC_P_W-1:0] prod_t;
  typedef logic signed [MAC_ACC_W-1:0] acc_t;
  typedef logic signed [MAC_SUM_W-1:0] sum_t;

  // ==========================================================================
  // Stage 1 : operand register
  // ==========================================================================

  logic                              s1_valid_r;
  mac_ctl_t                          s1_ctl_r;
  logic     [LANES-1:0][MAC_A_W-1:0] s1_a_r;
  logic     [LANES-1:0][MAC_A_W-1:0] s1_b_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_ctl_r <= i_ctl;
    s1_a_r   <= i_a;
    s1_b_r   <= i_b;
  end

  // ==========================================================================
  // Stage 2 : products
  // ==========================================================================

  logic                 s2_valid_r;
  mac_ctl_t             s2_ctl_r;
  prod_t    [LANES-1:0] s2_prod_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_ctl_r <= s1_ctl_r;
    for (int l = 0; l < LANES; l++) begin
      s2_prod_r[l] <= prod_t'($signed(s1_a_r[l])) * prod_t'($signed(s1_b_r[l]));
    end
  end

  // ==========================================================================
  // Stages 3 and 4 : adder tree over each half
  // ==========================================================================

  // The lane accumulators run two stages behind the products, so o_lane and
  // o_sum leave together without a delay line on the wider accumulators.
  acc_t     [MAC_HALVES-1:0][   HALF-1:0] tree_a;
  acc_t     [MAC_HALVES-1:0][NODES_A-1:0] tree_b;
  acc_t     [MAC_HALVES-1:0][NODES_A-1:0] s3_part_r;
  acc_t     [MAC_HALVES-1:0]              s4_part_r;
  prod_t    [     LANES-1:0]              s3_prod_r;
  prod_t    [     LANES-1:0]              s4_prod_r;
  logic                                   s3_valid_r;
  logic                                   s4_valid_r;
  mac_ctl_t                               s3_ctl_r;
  mac_ctl_t                               s4_ctl_r;

  // first levels
  always_comb begin
    for (int h = 0; h < MAC_HALVES; h++) begin
      for (int n = 0; n < HALF; n++) begin
        tree_a[h][n] = acc_t'(s2_prod_r[h*HALF+n]);
      end
      for (int level = 0; level < LEVELS_A; level++) begin
        for (int n = 0; n < (HALF >> (level + 1)); n++) begin
          tree_a[h][n] = tree_a[h][2*n] + tree_a[h][2*n+1];
        end
      end
    end
  end

  // remaining levels
  always_comb begin
    for (int h = 0; h < MAC_HALVES; h++) begin
      for (int n = 0; n < NODES_A; n++) begin
        tree_b[h][n] = s3_part_r[h][n];
      end
      for (int level = LEVELS_A; level < LEVELS; level++) begin
        for (int n = 0; n < (HALF >> (level + 1)); n++) begin
          tree_b[h][n] = tree_b[h][2*n] + tree_b[h][2*n+1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_ctl_r  <= s2_ctl_r;
    s3_prod_r <= s2_prod_r;
    s4_ctl_r  <= s3_ctl_r;
    s4_prod_r <= s3_prod_r;
    for (int h = 0; h < MAC_HALVES; h++) begin
      for (int n = 0; n < NODES_A; n++) begin
        s3_part_r[h][n] <= tree_a[h][n];
      end
      s4_part_r[h] <= tree_b[h][0];
    end
  end

  // ==========================================================================
  // Stage 5 : lane and half accumulators
  // ==========================================================================

  acc_t [     LANES-1:0] lane_acc_r;
  sum_t [MAC_HALVES-1:0] sum_acc_r;
  logic [MAC_HALVES-1:0] out_valid_r;
  logic [ MAC_TAG_W-1:0] out_tag_r;
  logic [     LANES-1:0] lane_valid_r;
  logic [     LANES-1:0] lane_first_r;

  // One valid and first flop per lane keeps the load of each to one
  // accumulator, where a shared flop would drive over a thousand enables.
  // The keep attribute stops synthesis from merging the copies again.
  for (genvar l = 0; l < LANES; l++) begin : g_lane_ctl
    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lane_valid_r[l] <= 1'b0;
      end else begin
        lane_valid_r[l] <= s3_valid_r;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      lane_first_r[l] <= s3_ctl_r.first[l/HALF];
    end

    always_ff @(posedge i_clk) begin
      if (lane_valid_r[l]) begin
        if (lane_first_r[l]) begin
          lane_acc_r[l] <= acc_t'(s4_prod_r[l]);
        end else begin
          lane_acc_r[l] <= lane_acc_r[l] + acc_t'(s4_prod_r[l]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= s4_valid_r ? s4_ctl_r.last : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      out_tag_r <= s4_ctl_r.tag;
      for (int h = 0; h < MAC_HALVES; h++) begin
        if (s4_ctl_r.first[h]) begin
          sum_acc_r[h] <= sum_t'(s4_part_r[h]);
        end else begin
          sum_acc_r[h] <= sum_acc_r[h] + sum_t'(s4_part_r[h]);
        end
      end
    end
  end

  assign o_valid = out_valid_r;
  assign o_tag   = out_tag_r;
  assign o_lane  = lane_acc_r;
  assign o_sum   = sum_acc_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // beats accumulated per half since its first, at most 2^MAC_GUARD
  logic [MAC_HALVES-1:0][MAC_GUARD+1:0] run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
    end else if (i_valid) begin
      for (int h = 0; h < MAC_HALVES; h++) begin
        if (i_ctl.first[h]) begin
          run_r[h] <= (MAC_GUARD + 2)'(1);
        end else if (run_r[h] <= (MAC_GUARD + 2)'(1 << MAC_GUARD)) begin
          run_r[h] <= run_r[h] + 1'b1;
        end
      end
    end
  end

  a_guard_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (run_r[0] <= (MAC_GUARD + 2)'(1 << MAC_GUARD))
    && (run_r[1] <= (MAC_GUARD + 2)'(1 << MAC_GUARD)));

  logic [LANES-1:0] lane_ovf;
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_ovf[l] = 1'b0;
      if (!s4_ctl_r.first[l/HALF]) begin
        lane_ovf[l] = ((MAC_ACC_W + 1)'(lane_acc_r[l]) + (MAC_ACC_W + 1)'(s4_prod_r[l]))
            != (MAC_ACC_W + 1)'(lane_acc_r[l] + acc_t'(s4_prod_r[l]));
      end
    end
  end

  a_lane_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s4_valid_r |-> lane_ovf == '0);
`endif
  // verilog_format: on

endmodule

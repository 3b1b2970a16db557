// ============================================================================
// bk_peak_keep.sv : threshold test and the four strongest peaks
// ============================================================================

module bk_peak_keep
  import bk_pkg::*;
  import bk_peak_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // from the suppression window
    input logic     i_cand_valid,
    input pk_cand_t i_cand,
    input logic     i_end,
    input logic     i_tag,

    // threshold constants by tag
    input pk_limit_t [1:0] i_limit,

    // finished list of a job
    output logic                      o_load,
    output logic                      o_load_tag,
    output pk_echo_t [    ECHOES-1:0] o_list,
    output logic     [ECHO_CNT_W-1:0] o_count,
    output logic                      o_busy
);

  localparam int MARGIN_SHIFT = 13;
  localparam int SCALE_SHIFT = 11;
  localparam logic [MC_W-1:0] MC_MAX = '1;
  localparam logic [R_W-1:0] R_MAX = '1;

  // ==========================================================================
  // Stage 1 : candidate register
  // ==========================================================================

  logic     s1_valid_r;
  logic     s1_end_r;
  logic     s1_tag_r;
  pk_cand_t s1_cand_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_end_r   <= 1'b0;
    end else begin
      s1_valid_r <= i_cand_valid;
      s1_end_r   <= i_end;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r  <= i_tag;
    s1_cand_r <= i_cand;
  end

  // ==========================================================================
  // Stage 2 : F * L, b * L, the margin and kq^2 * S2
  // ==========================================================================

  logic                           s2_valid_r;
  logic                           s2_end_r;
  logic                           s2_tag_r;
  logic        [      RBIN_W-1:0] s2_bin_r;
  logic        [      FPOS_W-1:0] s2_f_r;
  logic                           s2_sat_r;
  logic        [         X_W-1:0] s2_x_r;
  logic        [        BL_W-1:0] s2_bl_r;
  logic        [        MG_W-1:0] s2_mg_r;
  logic        [        KS_W-1:0] s2_ks_r;
  logic        [        S2_W-1:0] s2_energy_r;
  logic signed [  INTERP_P_W-1:0] s2_p_r;
  logic        [  INTERP_Q_W-1:0] s2_q_r;
  pk_limit_t                      s1_limit;
  logic signed [  INTERP_Q_W-1:0] s1_curve;
  logic        [KSQ_W+TMAG_W-1:0] s1_margin;

  assign s1_limit = i_limit[s1_tag_r];
  assign s1_margin = (KSQ_W + TMAG_W)'(s1_limit.k_sq) * (KSQ_W + TMAG_W)'(s1_limit.t_max);

  // interpolation terms, p = 0 and q = 1 without both neighbours
  assign s1_curve  = (INTERP_Q_W'(s1_cand_r.f) <<< 1) - INTERP_Q_W'(s1_cand_r.f_left)
      - INTERP_Q_W'(s1_cand_r.f_right);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_end_r   <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_end_r   <= s1_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r    <= s1_tag_r;
    s2_bin_r    <= s1_cand_r.bin;
    s2_f_r      <= s1_cand_r.f;
    s2_sat_r    <= s1_cand_r.sat;
    s2_x_r      <= X_W'(s1_cand_r.f) * X_W'(s1_cand_r.live);
    s2_bl_r     <= BL_W'(s1_cand_r.base) * BL_W'(s1_cand_r.live);
    s2_mg_r     <= MG_W'(s1_margin >> MARGIN_SHIFT);
    s2_ks_r     <= KS_W'(s1_limit.k_sq) * KS_W'(s1_limit.energy);
    s2_energy_r <= s1_limit.energy;
    if (s1_cand_r.near_ok) begin
      s2_p_r <= INTERP_P_W'(s1_cand_r.f_right) - INTERP_P_W'(s1_cand_r.f_left);
      s2_q_r <= unsigned'(s1_curve);
    end else begin
      s2_p_r <= '0;
      s2_q_r <= INTERP_Q_W'(1);
    end
  end

  // ==========================================================================
  // Stage 3 : M = F * L - Mg
  // ==========================================================================

  // M is clamped below 2^31. M^2 * 2^11 then still exceeds every right-hand
  // side and every confidence trial, so the clamp changes no result.
  logic                         s3_valid_r;
  logic                         s3_end_r;
  logic                         s3_tag_r;
  logic        [    RBIN_W-1:0] s3_bin_r;
  logic        [    FPOS_W-1:0] s3_f_r;
  logic                         s3_sat_r;
  logic                         s3_pos_r;
  logic        [      MC_W-1:0] s3_mc_r;
  logic        [      BL_W-1:0] s3_bl_r;
  logic        [      KS_W-1:0] s3_ks_r;
  logic        [      S2_W-1:0] s3_energy_r;
  logic signed [INTERP_P_W-1:0] s3_p_r;
  logic        [INTERP_Q_W-1:0] s3_q_r;
  logic        [       X_W-1:0] s2_m;
  logic                         s2_pos;
  logic                         s2_big;

  assign s2_pos = (s2_x_r > X_W'(s2_mg_r));
  assign s2_m   = s2_x_r - X_W'(s2_mg_r);
  assign s2_big = (s2_m[X_W-1:MC_W] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      s3_end_r   <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      s3_end_r   <= s2_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r    <= s2_tag_r;
    s3_bin_r    <= s2_bin_r;
    s3_f_r      <= s2_f_r;
    s3_sat_r    <= s2_sat_r;
    s3_pos_r    <= s2_pos;
    s3_mc_r     <= s2_big ? MC_MAX : s2_m[MC_W-1:0];
    s3_bl_r     <= s2_bl_r;
    s3_ks_r     <= s2_ks_r;
    s3_energy_r <= s2_energy_r;
    s3_p_r      <= s2_p_r;
    s3_q_r      <= s2_q_r;
  end

  // ==========================================================================
  // Stages 4 and 5 : M^2, kq^2 * S2 * b * L and S2 * b * L
  // ==========================================================================

  logic [MSQ_W-1:0] s5_msq;
  logic [LIM_W-1:0] s5_lim;
  logic [  Q_W-1:0] s5_scale;

  bk_peak_mul #(
      .A_W  (MC_W),
      .B_W  (MC_W),
      .PARTS(3)
  ) u_square (
      .i_clk    (i_clk),
      .i_a      (s3_mc_r),
      .i_b      (s3_mc_r),
      .o_product(s5_msq)
  );

  bk_peak_mul #(
      .A_W  (KS_W),
      .B_W  (BL_W),
      .PARTS(3)
  ) u_limit (
      .i_clk    (i_clk),
      .i_a      (s3_ks_r),
      .i_b      (s3_bl_r),
      .o_product(s5_lim)
  );

  bk_peak_mul #(
      .A_W  (S2_W),
      .B_W  (BL_W),
      .PARTS(3)
  ) u_scale (
      .i_clk    (i_clk),
      .i_a      (s3_energy_r),
      .i_b      (s3_bl_r),
      .o_product(s5_scale)
  );

  logic [1:0]                 side_valid_r;
  logic [1:0]                 side_end_r;
  logic [1:0]                 side_tag_r;
  logic [1:0][    RBIN_W-1:0] side_bin_r;
  logic [1:0][    FPOS_W-1:0] side_f_r;
  logic [1:0]                 side_sat_r;
  logic [1:0]                 side_pos_r;
  logic [1:0][INTERP_P_W-1:0] side_p_r;
  logic [1:0][INTERP_Q_W-1:0] side_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= '0;
      side_end_r   <= '0;
    end else begin
      side_valid_r <= {side_valid_r[0], s3_valid_r};
      side_end_r   <= {side_end_r[0], s3_end_r};
    end
  end

  always_ff @(posedge i_clk) begin
    side_tag_r <= {side_tag_r[0], s3_tag_r};
    side_bin_r <= {side_bin_r[0], s3_bin_r};
    side_f_r   <= {side_f_r[0], s3_f_r};
    side_sat_r <= {side_sat_r[0], s3_sat_r};
    side_pos_r <= {side_pos_r[0], s3_pos_r};
    side_p_r   <= {side_p_r[0], s3_p_r};
    side_q_r   <= {side_q_r[0], s3_q_r};
  end

  // ==========================================================================
  // Stage 6 : threshold
  // ==========================================================================

  localparam int RW_W = MSQ_W + SCALE_SHIFT;

  logic                s6_pass_r;
  logic                s6_end_r;
  logic                s6_tag_r;
  pk_echo_t            s6_echo_r;
  logic     [RW_W-1:0] s5_r_wide;

  assign s5_r_wide = RW_W'(s5_msq) << SCALE_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_pass_r <= 1'b0;
      s6_end_r  <= 1'b0;
    end else begin
      s6_pass_r <= side_valid_r[1] && side_pos_r[1] && (s5_r_wide > RW_W'(s5_lim));
      s6_end_r  <= side_end_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    s6_tag_r        <= side_tag_r[1];
    s6_echo_r.bin   <= side_bin_r[1];
    s6_echo_r.f     <= side_f_r[1];
    s6_echo_r.r     <= (s5_r_wide[RW_W-1:R_W] != '0) ? R_MAX : s5_r_wide[R_W-1:0];
    s6_echo_r.scale <= s5_scale;
    s6_echo_r.p     <= side_p_r[1];
    s6_echo_r.q     <= side_q_r[1];
    s6_echo_r.sat   <= side_sat_r[1];
  end

  // ==========================================================================
  // Four strongest, sorted by F
  // ==========================================================================

  // Entries are kept in decreasing F. A new peak goes behind entries of equal
  // F, because it has the higher bin (or later zoom window) and ties go to
  // the lower one.
  pk_echo_t [    ECHOES-1:0] list_r;
  logic     [    ECHOES-1:0] used_r;
  pk_echo_t [    ECHOES-1:0] list_nxt;
  logic     [    ECHOES-1:0] used_nxt;
  logic     [    ECHOES-1:0] beats;
  logic     [ECHO_CNT_W-1:0] count_nxt;

  always_comb begin
    for (int k = 0; k < ECHOES; k++) begin
      beats[k] = !used_r[k] || (s6_echo_r.f > list_r[k].f);
    end

    list_nxt = list_r;
    used_nxt = used_r;
    if (s6_pass_r) begin
      for (int k = 0; k < ECHOES; k++) begin
        if (beats[k]) begin
          if ((k == 0) || !beats[k-1]) begin
            list_nxt[k] = s6_echo_r;
          end else begin
            list_nxt[k] = list_r[k-1];
          end
          used_nxt[k] = (k == 0) ? 1'b1 : used_r[k-1] || !beats[k-1];
        end
      end
    end

    count_nxt = '0;
    for (int k = 0; k < ECHOES; k++) begin
      count_nxt = count_nxt + ECHO_CNT_W'(used_nxt[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r <= '0;
    end else if (s6_end_r) begin
      used_r <= '0;
    end else begin
      used_r <= used_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
  end

  assign o_load     = s6_end_r;
  assign o_load_tag = s6_tag_r;
  assign o_list     = list_nxt;
  assign o_count    = count_nxt;
  assign o_busy     = s1_end_r || s2_end_r || s3_end_r || (side_end_r != '0) || s6_end_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_list_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!used_r[1] || (list_r[0].f >= list_r[1].f))
      && (!used_r[2] || (list_r[1].f >= list_r[2].f))
      && (!used_r[3] || (list_r[2].f >= list_r[3].f)));

  a_list_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!used_r[3] || used_r[2]) && (!used_r[2] || used_r[1]) && (!used_r[1] || used_r[0]));

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {s1_end_r, s2_end_r, s3_end_r, side_end_r, s6_end_r}
  ));

  // a passing candidate has M > 0, so its F is positive
  a_pass_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s6_pass_r |-> s6_echo_r.f != '0);

  a_margin_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s1_valid_r |-> (s1_margin >> MARGIN_SHIFT) < (KSQ_W + TMAG_W)'(2 ** MG_W));
`endif

endmodule

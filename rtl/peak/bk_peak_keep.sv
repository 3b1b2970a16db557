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

    // job values by tag
    input logic [1:0][KSQ_W-1:0] i_k_sq,
    input logic [1:0][      2:0] i_pre_len_log2,
    input amb_t [1:0]            i_amb,

    // finished list of a job
    output logic                      o_load,
    output logic                      o_load_tag,
    output pk_echo_t [    ECHOES-1:0] o_list,
    output logic     [ECHO_CNT_W-1:0] o_count,
    output logic                      o_busy
);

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
  // Stage 2 : v^2 and k^2 * A_sum
  // ==========================================================================

  logic                  s2_valid_r;
  logic                  s2_end_r;
  logic                  s2_tag_r;
  pk_cand_t              s2_cand_r;
  logic     [  SQ_W-1:0] s2_sq_r;
  logic     [KAMB_W-1:0] s2_kamb_r;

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
    s2_tag_r  <= s1_tag_r;
    s2_cand_r <= s1_cand_r;
    s2_sq_r   <= SQ_W'(s1_cand_r.v) * SQ_W'(s1_cand_r.v);
    s2_kamb_r <= KAMB_W'(i_k_sq[s1_tag_r]) * KAMB_W'(i_amb[s1_tag_r]);
  end

  // ==========================================================================
  // Stage 3 : L * v^2 and the scaled threshold
  // ==========================================================================

  logic              s3_valid_r;
  logic              s3_end_r;
  logic              s3_tag_r;
  logic [RBIN_W-1:0] s3_bin_r;
  logic [VPOS_W-1:0] s3_v_r;
  logic              s3_sat_r;
  logic [   M_W-1:0] s3_m_r;
  logic [   C_W-1:0] s3_c_r;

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
    s3_tag_r <= s2_tag_r;
    s3_bin_r <= s2_cand_r.bin;
    s3_v_r   <= s2_cand_r.v;
    s3_sat_r <= s2_cand_r.sat;
    s3_m_r   <= M_W'(s2_cand_r.live) * M_W'(s2_sq_r);
    s3_c_r   <= C_W'(s2_kamb_r) << ({1'b0, i_pre_len_log2[s2_tag_r]} + 4'd3);
  end

  // ==========================================================================
  // Stage 4 : threshold
  // ==========================================================================

  logic     s4_pass_r;
  logic     s4_end_r;
  logic     s4_tag_r;
  pk_echo_t s4_echo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_pass_r <= 1'b0;
      s4_end_r  <= 1'b0;
    end else begin
      s4_pass_r <= s3_valid_r && (s3_m_r > M_W'(s3_c_r));
      s4_end_r  <= s3_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s4_tag_r      <= s3_tag_r;
    s4_echo_r.bin <= s3_bin_r;
    s4_echo_r.v   <= s3_v_r;
    s4_echo_r.m   <= s3_m_r;
    s4_echo_r.sat <= s3_sat_r;
  end

  // ==========================================================================
  // Four strongest, sorted by v
  // ==========================================================================

  // Entries are kept in decreasing v. A new peak goes behind entries of equal
  // v, because it has the higher bin and ties go to the lower bin.
  pk_echo_t [    ECHOES-1:0] list_r;
  logic     [    ECHOES-1:0] used_r;
  pk_echo_t [    ECHOES-1:0] list_nxt;
  logic     [    ECHOES-1:0] used_nxt;
  logic     [    ECHOES-1:0] beats;
  logic     [ECHO_CNT_W-1:0] count_nxt;

  always_comb begin
    for (int k = 0; k < ECHOES; k++) begin
      beats[k] = !used_r[k] || (s4_echo_r.v > list_r[k].v);
    end

    list_nxt = list_r;
    used_nxt = used_r;
    if (s4_pass_r) begin
      for (int k = 0; k < ECHOES; k++) begin
        if (beats[k]) begin
          if ((k == 0) || !beats[k-1]) begin
            list_nxt[k] = s4_echo_r;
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
    end else if (s4_end_r) begin
      used_r <= '0;
    end else begin
      used_r <= used_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    list_r <= list_nxt;
  end

  assign o_load     = s4_end_r;
  assign o_load_tag = s4_tag_r;
  assign o_list     = list_nxt;
  assign o_count    = count_nxt;
  assign o_busy     = s1_end_r || s2_end_r || s3_end_r || s4_end_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_list_sorted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!used_r[1] || (list_r[0].v >= list_r[1].v))
      && (!used_r[2] || (list_r[1].v >= list_r[2].v))
      && (!used_r[3] || (list_r[2].v >= list_r[3].v)));

  a_list_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!used_r[3] || used_r[2]) && (!used_r[2] || used_r[1]) && (!used_r[1] || used_r[0]));

  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {s1_end_r, s2_end_r, s3_end_r, s4_end_r}
  ));
`endif

endmodule

// ============================================================================
// bk_mfilt.sv : matched filter on the MAC array
// ============================================================================

module bk_mfilt
  import bk_pkg::*;
  import bk_mac_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input mfilt_ctx_t [NUM_CTX-1:0] i_ctx,

    // residual stream from the canceller
    input  logic     i_valid,
    output logic     o_ready,
    input  xt_beat_t i_beat,

    // filtered stream to the peak detector
    output logic     o_valid,
    input  logic     i_ready,
    output mf_beat_t o_beat,

    // MAC client port
    output logic                                        o_mac_valid,
    input  logic                                        i_mac_ready,
    output mac_ctl_t                                    o_mac_ctl,
    output logic signed [     LANES-1:0][  MAC_A_W-1:0] o_mac_a,
    output logic signed [     LANES-1:0][  MAC_A_W-1:0] o_mac_b,
    input  logic        [MAC_HALVES-1:0]                i_mac_valid,
    input  logic        [ MAC_TAG_W-1:0]                i_mac_tag,
    input  logic signed [MAC_HALVES-1:0][MAC_SUM_W-1:0] i_mac_sum
);

  localparam int HALF = LANES / 2;
  localparam int BEATS = TAPS / HALF;
  localparam int BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int WIN = TAPS / 2 + 1;
  localparam int CENTRE = WIN / 2;
  localparam int BINS = 2 * WIN;
  localparam int TAIL_W = $clog2(CENTRE + 1);
  localparam int IN_DEPTH = 2;
  localparam int OUT_DEPTH = 8;
  localparam int SLOT_W = $clog2(OUT_DEPTH);
  localparam int ROUND_SHIFT = TAP_FRAC;

  // tag fields
  localparam int TAG_ENERGY = SLOT_W;
  localparam int TAG_PARITY = SLOT_W + 1;
  localparam int TAG_USED = SLOT_W + 2;

  // per-pair fields that travel with the centre bin
  typedef struct packed {
    job_t              job;
    logic [PAIR_W-1:0] pair;
    base_t [1:0]       base;
    live_t [1:0]       live;
    logic [1:0]        nodata;
    logic [1:0]        sat;
    logic              double_talk;
    logic              last;
  } pair_info_t;

  typedef logic signed [MAC_SUM_W-1:0] sum_t;

  // ==========================================================================
  // Input buffer
  // ==========================================================================

  // Two entries keep o_ready off the array's ready, which depends on the
  // canceller's own MAC requests.
  xt_beat_t [IN_DEPTH-1:0] in_mem_r;
  logic                    in_wr_r;
  logic                    in_rd_r;
  logic     [         1:0] in_count_r;
  logic                    in_push;
  logic                    in_pop;
  logic                    head_valid;
  xt_beat_t                head;
  logic                    run_r;

  // ready comes from a flop, so nothing is taken in reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  assign o_ready    = run_r && (in_count_r != 2'(IN_DEPTH));
  assign in_push    = i_valid && o_ready;
  assign head_valid = (in_count_r != '0);
  assign head       = in_mem_r[in_rd_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_wr_r    <= 1'b0;
      in_rd_r    <= 1'b0;
      in_count_r <= '0;
    end else begin
      if (in_push) begin
        in_wr_r <= !in_wr_r;
      end
      if (in_pop) begin
        in_rd_r <= !in_rd_r;
      end
      in_count_r <= in_count_r + 2'(in_push) - 2'(in_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_push) begin
      in_mem_r[in_wr_r] <= i_beat;
    end
  end

  // ==========================================================================
  // Window control
  // ==========================================================================

  // The window holds pairs j-4 .. j+4 around the centre pair j, newest in
  // slot 0. Slots of another job read as zero.
  logic       [   WIN-1:0]      win_valid_r;
  logic       [   WIN-1:0]      win_par_r;
  lambda_t    [   WIN-1:0][1:0] win_resid_r;
  pair_info_t [  CENTRE:0]      win_info_r;

  logic                         job_open_r;
  logic                         par_r;
  logic       [TAIL_W-1:0]      tail_r;
  logic                         tail_par_r;
  logic                         task_r;
  logic       [BEAT_W-1:0]      beat_r;
  logic       [SLOT_W-1:0]      slot_r;

  logic                         head_take;
  logic                         head_drop;
  logic                         head_start;
  logic                         head_zoom;
  logic                         seg_start;
  logic                         seg_end;
  logic                         in_par;
  logic                         can_step;
  logic                         step_in;
  logic                         step_flush;
  logic                         step;
  logic       [   WIN-1:0]      newer;
  logic       [   WIN-1:0]      slot_shift;
  logic       [   WIN-1:0]      slot_clear;
  logic       [   WIN-1:0]      win_valid_nxt;

  logic                         issue_energy;
  logic                         issue_pair;
  logic                         mac_fire;
  logic                         pair_fire;
  logic                         task_done;
  logic                         alloc;
  logic                         credit_ok;
  logic       [SLOT_W-1:0]      alloc_ptr_r;
  logic       [SLOT_W-1:0]      rd_ptr_r;
  logic       [  SLOT_W:0]      used_r;

  // Each zoom window is filtered on its own, so it is run as a segment of
  // its own, like a job: the parity flips at its first pair and its last
  // pairs leave the window before the next window's bins are used.
  assign head_start = (head.pair == '0);
  assign head_zoom  = (head.job.kind == JOB_ZOOM);
  assign seg_start  = !job_open_r || (head_zoom && head.pair[3:0] == 4'h0);
  assign seg_end    = head.last || (head_zoom && head.pair[3:0] == 4'hF);
  assign head_take  = head_valid && (job_open_r || head_start);
  assign head_drop  = head_valid && !job_open_r && !head_start;
  assign in_par     = seg_start ? !par_r : par_r;

  assign can_step   = !task_r || task_done;
  assign step_in    = head_take && can_step;
  assign step_flush = !head_take && (tail_r != '0) && can_step;
  assign step       = step_in || step_flush;
  assign in_pop     = step_in || head_drop;

  // A flush step moves only the finished job: slots of the next job already
  // at the top stay put, and the gap opens below them.
  always_comb begin
    for (int s = 0; s < WIN; s++) begin
      newer[s] = win_valid_r[s] && (win_par_r[s] != tail_par_r);
    end
    for (int s = 0; s < WIN; s++) begin
      if (step_in) begin
        slot_shift[s] = 1'b1;
        slot_clear[s] = 1'b0;
      end else if (step_flush && !newer[s]) begin
        slot_clear[s] = (s == 0) || newer[s-1];
        slot_shift[s] = !slot_clear[s];
      end else begin
        slot_shift[s] = 1'b0;
        slot_clear[s] = 1'b0;
      end
    end

    win_valid_nxt = win_valid_r;
    for (int s = 0; s < WIN; s++) begin
      if (slot_clear[s]) begin
        win_valid_nxt[s] = 1'b0;
      end else if (slot_shift[s]) begin
        win_valid_nxt[s] = (s == 0) ? 1'b1 : win_valid_r[s-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_valid_r <= '0;
    end else begin
      win_valid_r <= win_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < WIN; s++) begin
      if (slot_shift[s]) begin
        if (s == 0) begin
          win_par_r[s]   <= in_par;
          win_resid_r[s] <= head.resid;
        end else begin
          win_par_r[s]   <= win_par_r[s-1];
          win_resid_r[s] <= win_resid_r[s-1];
        end
      end
    end
    for (int s = 0; s <= CENTRE; s++) begin
      if (slot_shift[s]) begin
        if (s == 0) begin
          win_info_r[s].job         <= head.job;
          win_info_r[s].pair        <= head.pair;
          win_info_r[s].base        <= head.base;
          win_info_r[s].live        <= head.live;
          win_info_r[s].nodata      <= head.nodata;
          win_info_r[s].sat         <= head.sat;
          win_info_r[s].double_talk <= head.double_talk;
          win_info_r[s].last        <= head.last;
        end else begin
          win_info_r[s] <= win_info_r[s-1];
        end
      end
    end
  end

  // job order and the tail still to be pushed to the centre
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_open_r <= 1'b0;
      par_r      <= 1'b0;
      tail_r     <= '0;
      tail_par_r <= 1'b0;
    end else begin
      if (step_in) begin
        job_open_r <= !head.last;
        par_r      <= in_par;
      end
      if (step_in && seg_end) begin
        tail_r     <= TAIL_W'(CENTRE);
        tail_par_r <= in_par;
      end else if (step && (tail_r != '0)) begin
        tail_r <= tail_r - 1'b1;
      end
    end
  end

  // centre pair waiting for its beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      task_r <= 1'b0;
      beat_r <= '0;
      slot_r <= '0;
    end else begin
      if (step) begin
        task_r <= win_valid_nxt[CENTRE];
      end else if (task_done) begin
        task_r <= 1'b0;
      end
      if (pair_fire) begin
        beat_r <= (beat_r == BEAT_W'(BEATS - 1)) ? '0 : beat_r + 1'b1;
      end
      if (alloc) begin
        slot_r <= alloc_ptr_r;
      end
    end
  end

  // ==========================================================================
  // Template, energy and largest tap
  // ==========================================================================

  mfilt_ctx_t                         head_ctx;

  tap_t       [       1:0][ TAPS-1:0] tmpl_r;
  logic                               energy_pend_r;
  logic                               energy_par_r;
  logic       [BEAT_W-1:0]            energy_beat_r;
  logic                               tmax_load_r;
  logic                               tmax_par_r;
  logic       [       1:0][TAP_W-1:0] tmax_r;
  logic       [       1:0][ S2_W-1:0] energy_r;
  logic       [  TAPS-1:0][TAP_W-1:0] tap_mag;
  logic       [ TAP_W-1:0]            tap_max;

  assign head_ctx = i_ctx[head.job.ctx];

  always_ff @(posedge i_clk) begin
    if (step_in && seg_start) begin
      if (head_zoom) begin
        tmpl_r[in_par] <= head_ctx.tmpl_zoom;
      end else begin
        tmpl_r[in_par] <= head_ctx.tmpl_coarse;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      energy_pend_r <= 1'b0;
      energy_par_r  <= 1'b0;
      energy_beat_r <= '0;
      tmax_load_r   <= 1'b0;
      tmax_par_r    <= 1'b0;
    end else begin
      if (step_in && seg_start) begin
        energy_pend_r <= 1'b1;
        energy_par_r  <= in_par;
      end else if (mac_fire && issue_energy && (energy_beat_r == BEAT_W'(BEATS - 1))) begin
        energy_pend_r <= 1'b0;
      end
      if (mac_fire && issue_energy) begin
        energy_beat_r <= (energy_beat_r == BEAT_W'(BEATS - 1)) ? '0 : energy_beat_r + 1'b1;
      end
      tmax_load_r <= step_in && seg_start;
      if (step_in && seg_start) begin
        tmax_par_r <= in_par;
      end
    end
  end

  // largest tap magnitude, -32768 taken as 32767
  always_comb begin
    for (int k = 0; k < TAPS; k++) begin
      if (tmpl_r[tmax_par_r][k] == {1'b1, {(TAP_W - 1) {1'b0}}}) begin
        tap_mag[k] = {1'b0, {(TAP_W - 1) {1'b1}}};
      end else if (tmpl_r[tmax_par_r][k][TAP_W-1]) begin
        tap_mag[k] = -tmpl_r[tmax_par_r][k];
      end else begin
        tap_mag[k] = tmpl_r[tmax_par_r][k];
      end
    end
    for (int level = 0; level < $clog2(TAPS); level++) begin
      for (int n = 0; n < (TAPS >> (level + 1)); n++) begin
        tap_mag[n] = (tap_mag[2*n] >= tap_mag[2*n+1]) ? tap_mag[2*n] : tap_mag[2*n+1];
      end
    end
    tap_max = tap_mag[0];
  end

  always_ff @(posedge i_clk) begin
    if (tmax_load_r) begin
      tmax_r[tmax_par_r] <= tap_max;
    end
  end

  // ==========================================================================
  // Array beats
  // ==========================================================================

  logic    [  BINS-1:0] win_bin_use;
  lambda_t [  BINS-1:0] win_bin;
  tap_t    [  TAPS-1:0] tmpl;
  logic    [BEAT_W-1:0] beat;
  logic    [SLOT_W-1:0] tag_slot;

  assign credit_ok    = (used_r < (SLOT_W + 1)'(OUT_DEPTH));
  assign issue_energy = energy_pend_r && (beat_r == '0);
  assign issue_pair   = !issue_energy && task_r && ((beat_r != '0) || credit_ok);
  assign o_mac_valid  = issue_energy || issue_pair;
  assign mac_fire     = o_mac_valid && i_mac_ready;
  assign pair_fire    = mac_fire && issue_pair;
  assign task_done    = pair_fire && (beat_r == BEAT_W'(BEATS - 1));
  assign alloc        = pair_fire && (beat_r == '0);

  assign beat         = issue_energy ? energy_beat_r : beat_r;
  assign tmpl         = issue_energy ? tmpl_r[energy_par_r] : tmpl_r[win_par_r[CENTRE]];
  assign tag_slot     = (beat_r == '0) ? alloc_ptr_r : slot_r;

  // bin n of the window is range bin 2j - 8 + n
  always_comb begin
    for (int n = 0; n < BINS; n++) begin
      win_bin_use[n] = win_valid_r[WIN-1-n/2] && (win_par_r[WIN-1-n/2] == win_par_r[CENTRE]);
      win_bin[n]    = win_bin_use[n] ? win_resid_r[WIN-1-n/2][n%2] : '0;
    end
  end

  always_comb begin
    for (int l = 0; l < HALF; l++) begin
      automatic int tap = int'(beat) * HALF + l;
      if (issue_energy) begin
        o_mac_a[l]      = tmpl[tap];
        o_mac_b[l]      = tmpl[tap];
        o_mac_a[HALF+l] = '0;
        o_mac_b[HALF+l] = '0;
      end else begin
        o_mac_a[l]      = tmpl[tap];
        o_mac_b[l]      = win_bin[tap+1];
        o_mac_a[HALF+l] = tmpl[tap];
        o_mac_b[HALF+l] = win_bin[tap+2];
      end
    end

    o_mac_ctl.first = (beat == '0) ? 2'b11 : 2'b00;
    o_mac_ctl.last = (beat == BEAT_W'(BEATS - 1)) ? 2'b11 : 2'b00;
    o_mac_ctl.tag = '0;
    o_mac_ctl.tag[SLOT_W-1:0] = tag_slot;
    o_mac_ctl.tag[TAG_ENERGY] = issue_energy;
    o_mac_ctl.tag[TAG_PARITY] = energy_par_r;
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================

  // A slot is taken when the first beat of its pair is issued and filled when
  // the result returns, so the array never has more results in flight than
  // the buffer has room for.
  pair_info_t [OUT_DEPTH-1:0]            out_info_r;
  logic       [OUT_DEPTH-1:0]            out_par_r;
  mf_t        [OUT_DEPTH-1:0][      1:0] out_mf_r;
  logic       [OUT_DEPTH-1:0][ S2_W-1:0] out_energy_r;
  logic       [OUT_DEPTH-1:0][TAP_W-1:0] out_tmax_r;
  logic       [OUT_DEPTH-1:0]            out_pend_r;
  logic       [OUT_DEPTH-1:0]            out_full_r;

  logic                                  fill;
  logic                                  fill_energy;
  logic       [   SLOT_W-1:0]            fill_slot;
  logic                                  fill_par;
  sum_t       [          1:0]            rounded;
  logic                                  pop;

  assign fill_energy = i_mac_valid[0] && i_mac_tag[TAG_ENERGY];
  assign fill        = i_mac_valid[0] && !i_mac_tag[TAG_ENERGY];
  assign fill_slot   = i_mac_tag[SLOT_W-1:0];
  assign fill_par    = out_par_r[fill_slot];
  assign pop         = o_valid && i_ready;

  always_comb begin
    for (int h = 0; h < MAC_HALVES; h++) begin
      rounded[h] = i_mac_sum[h] + sum_t'(1 << (ROUND_SHIFT - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pend_r  <= '0;
      out_full_r  <= '0;
      alloc_ptr_r <= '0;
      rd_ptr_r    <= '0;
      used_r      <= '0;
    end else begin
      if (alloc) begin
        out_pend_r[alloc_ptr_r] <= 1'b1;
        alloc_ptr_r             <= alloc_ptr_r + 1'b1;
      end
      if (fill) begin
        out_pend_r[fill_slot] <= 1'b0;
        out_full_r[fill_slot] <= 1'b1;
      end
      if (pop) begin
        out_full_r[rd_ptr_r] <= 1'b0;
        rd_ptr_r             <= rd_ptr_r + 1'b1;
      end
      used_r <= used_r + (SLOT_W + 1)'(alloc) - (SLOT_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      out_info_r[alloc_ptr_r] <= win_info_r[CENTRE];
      out_par_r[alloc_ptr_r]  <= win_par_r[CENTRE];
    end
    if (fill) begin
      for (int h = 0; h < MAC_HALVES; h++) begin
        out_mf_r[fill_slot][h] <= rounded[h][ROUND_SHIFT+:MF_W];
      end
      out_energy_r[fill_slot] <= energy_r[fill_par];
      out_tmax_r[fill_slot]   <= tmax_r[fill_par];
    end
    if (fill_energy) begin
      energy_r[i_mac_tag[TAG_PARITY]] <= rounded[0][ROUND_SHIFT+:S2_W];
    end
  end

  assign o_valid = out_full_r[rd_ptr_r];

  always_comb begin
    o_beat.job         = out_info_r[rd_ptr_r].job;
    o_beat.pair        = out_info_r[rd_ptr_r].pair;
    o_beat.mf          = out_mf_r[rd_ptr_r];
    o_beat.base        = out_info_r[rd_ptr_r].base;
    o_beat.live        = out_info_r[rd_ptr_r].live;
    o_beat.nodata      = out_info_r[rd_ptr_r].nodata;
    o_beat.sat         = out_info_r[rd_ptr_r].sat;
    o_beat.energy      = out_energy_r[rd_ptr_r];
    o_beat.tap_max     = out_tmax_r[rd_ptr_r];
    o_beat.double_talk = out_info_r[rd_ptr_r].double_talk;
    o_beat.last        = out_info_r[rd_ptr_r].last;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // input pair order, checked from the first pair 0 after reset
  logic                  in_sync_r;
  logic                  in_open_r;
  logic [PAIR_W-1:0]     in_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_sync_r <= 1'b0;
      in_open_r <= 1'b0;
      in_next_r <= '0;
    end else if (in_push && (in_sync_r || (i_beat.pair == '0))) begin
      in_sync_r <= 1'b1;
      in_open_r <= !i_beat.last;
      in_next_r <= i_beat.pair + 1'b1;
    end
  end

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_push && in_sync_r |-> i_beat.pair == (in_open_r ? in_next_r : '0));

  a_last_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    in_push |-> i_beat.last == (i_beat.pair == ((i_beat.job.kind == JOB_ZOOM)
                                ? PAIR_W'(ZOOM_PAIRS - 1) : PAIR_W'(RANGE_PAIRS - 1))));

  // a new segment's energy beat is issued before the previous one is used
  a_energy_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_in && seg_start |-> !energy_pend_r || (mac_fire && issue_energy));

  a_in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(i_beat));

  a_out_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(o_beat));

  a_mac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mac_valid && !i_mac_ready |=> o_mac_valid
      && $stable(o_mac_ctl) && $stable(o_mac_a) && $stable(o_mac_b));

  a_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (used_r <= (SLOT_W + 1)'(OUT_DEPTH)) && (!alloc || (used_r < (SLOT_W + 1)'(OUT_DEPTH))));

  a_fill_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill |-> out_pend_r[fill_slot] && (fill_slot == rd_ptr_r + SLOT_W'($countones(out_full_r))));

  a_both_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_mac_valid == 2'b00) || (i_mac_valid == 2'b11));

  a_tag_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_mac_valid[0] |-> i_mac_tag[MAC_TAG_W-1:TAG_USED] == '0);

  a_centre_moves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_flush |-> !newer[CENTRE]);

  a_mf_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fill |-> (rounded[0][MAC_SUM_W-1:ROUND_SHIFT+MF_W-1] == '0
              || rounded[0][MAC_SUM_W-1:ROUND_SHIFT+MF_W-1] == '1)
          && (rounded[1][MAC_SUM_W-1:ROUND_SHIFT+MF_W-1] == '0
              || rounded[1][MAC_SUM_W-1:ROUND_SHIFT+MF_W-1] == '1));
`endif
  // verilog_format: on

endmodule

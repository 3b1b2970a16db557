// ============================================================================
// bk_xtalk_batch.sv : NLMS adaptation batch over every channel
// ============================================================================

module bk_xtalk_batch
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
#(
    parameter int NUM_CH = 32,
    parameter int LANES = 32,
    parameter int MAC_LAT = 8,
    parameter int D_ADDR_W = $clog2(NUM_CH * SAMPLES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_start,
    input  logic [NUM_CH-1:0] i_adapt,
    input  logic [XT_R_W-1:0] i_range,
    output logic              o_active,
    output logic              o_done,

    // weight store
    output logic                                   o_rd_req,
    output logic        [   CH_W-1:0]              o_rd_ch,
    input  logic                                   i_rd_en,
    output logic                                   o_wr_en,
    output logic        [   CH_W-1:0]              o_wr_ch,
    output group_t                                 o_wr_group,
    output logic signed [LANES/2-1:0][DELTA_W-1:0] o_wr_delta,

    // stored d values, oldest pair on port 0
    output logic [1:0]               o_d_rd_en,
    output logic [1:0][D_ADDR_W-1:0] o_d_rd_addr,
    input  logic [1:0][     D_W-1:0] i_d_rd_data,

    // normalized steps
    input logic [Q_W-1:0] i_quot [SAMPLES],
    input logic [Z_W-1:0] i_shift[SAMPLES],

    // beats
    output logic               o_filt_valid,
    output logic    [CH_W-1:0] o_filt_ch,
    output sample_t            o_filt_sample,
    input  logic               i_filt_take,
    output logic               o_upd_valid,
    output sample_t            o_upd_sample,
    output weight_t            o_upd_step,
    input  logic               i_upd_beat,
    input  group_t             i_upd_group,
    input  logic               i_upd_take,

    // MAC results
    input logic        [            1:0]                i_mac_valid,
    input logic        [  MAC_TAG_W-1:0]                i_mac_tag,
    input logic signed [      LANES-1:0][MAC_ACC_W-1:0] i_mac_lane,
    input logic signed [MAC_ACC_W+4-1:0]                i_mac_sum0
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int HALF = LANES / 2;
  localparam int SUM_W = MAC_ACC_W + 4;
  localparam int QUEUE_DEPTH = 1 << $clog2(MAC_LAT + 8);
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int META_DEPTH = 1 << $clog2(MAC_LAT + 4);
  localparam int META_W = $clog2(META_DEPTH);
  localparam int STEP_T_W = STEP_U_W + 1;
  localparam logic [CH_W-1:0] CH_LAST = CH_W'(unsigned'(NUM_CH - 1));

  // ==========================================================================
  // Pair order and filter reads
  // ==========================================================================

  logic                 run_r;
  logic                 order_done_r;
  logic    [  CH_W-1:0] order_ch_r;
  sample_t              order_sample_r;
  logic    [NUM_CH-1:0] adapt_r;
  logic    [NUM_CH-1:0] pending_r;
  logic    [NUM_CH-1:0] pending_set;
  logic    [NUM_CH-1:0] pending_clear;
  logic    [ QUEUE_W:0] inflight_r;
  logic                 filt_valid_r;
  logic    [  CH_W-1:0] filt_ch_r;
  sample_t              filt_sample_r;
  logic                 order_adapts;
  logic                 order_blocked;
  logic                 load;
  logic                 rd_req;
  logic                 skip;
  logic                 order_step;
  logic                 order_end;

  assign order_adapts = adapt_r[order_ch_r[$clog2(NUM_CH)-1:0]];
  assign order_blocked = pending_r[order_ch_r[$clog2(
      NUM_CH
  )-1:0]] || inflight_r == (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign rd_req = run_r && !order_done_r && order_adapts && !order_blocked;
  assign skip = run_r && !order_done_r && !order_adapts;
  assign order_step = load || skip;
  assign order_end = (order_ch_r == CH_LAST) && ({1'b0, order_sample_r} + 1'b1 == i_range);

  // The parent issues the read when the filter slot is free or taken in the
  // same cycle, so that the handshake never runs from a port to a port here.
  assign load = i_rd_en;

  assign o_rd_req = rd_req;
  assign o_rd_ch = order_ch_r;

  always_comb begin
    pending_set = '0;
    if (load) pending_set[order_ch_r[$clog2(NUM_CH)-1:0]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r          <= 1'b0;
      order_done_r   <= 1'b1;
      order_ch_r     <= '0;
      order_sample_r <= '0;
      adapt_r        <= '0;
      pending_r      <= '0;
      inflight_r     <= '0;
      filt_valid_r   <= 1'b0;
      filt_ch_r      <= '0;
      filt_sample_r  <= '0;
    end else begin
      if (i_start) begin
        run_r          <= 1'b1;
        order_done_r   <= (i_range == '0) || (i_adapt == '0);
        order_ch_r     <= '0;
        order_sample_r <= '0;
        adapt_r        <= i_adapt;
      end else if (o_done) begin
        run_r <= 1'b0;
      end else if (order_step) begin
        if (order_end) begin
          order_done_r <= 1'b1;
        end else if (order_ch_r == CH_LAST) begin
          order_ch_r     <= '0;
          order_sample_r <= order_sample_r + 1'b1;
        end else begin
          order_ch_r <= order_ch_r + 1'b1;
        end
      end

      pending_r  <= (pending_r | pending_set) & ~pending_clear;
      inflight_r <= inflight_r + (QUEUE_W + 1)'(load) - (QUEUE_W + 1)'(i_upd_take);

      if (load) begin
        filt_valid_r  <= 1'b1;
        filt_ch_r     <= order_ch_r;
        filt_sample_r <= order_sample_r;
      end else if (i_filt_take) begin
        filt_valid_r <= 1'b0;
      end
    end
  end

  assign o_active = run_r;
  assign o_done = run_r && order_done_r && !filt_valid_r && pending_r == '0 && inflight_r == '0;
  assign o_filt_valid = filt_valid_r;
  assign o_filt_ch = filt_ch_r;
  assign o_filt_sample = filt_sample_r;

  // ==========================================================================
  // Filter pairs in flight
  // ==========================================================================

  // half 1 of the array and the spare tag bits carry nothing for the batch
  // filter result
  /* verilator lint_off UNUSEDSIGNAL */
  xt_tag_t result_tag;
  logic [SUM_W-1:0] result_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    filt_result;
  logic    upd_result;

  assign result_tag  = xt_tag_t'(i_mac_tag);
  assign filt_result = i_mac_valid[0] && result_tag.kind == KIND_BATCH && result_tag.filter;
  assign upd_result  = i_mac_valid[1] && result_tag.kind == KIND_BATCH && result_tag.update;

  // The d values of the two oldest pairs in the array are read on both ports
  // of the d store in every cycle. A result then finds its value ready, also
  // when the result before it came in the previous cycle and moved it up.
  logic    [  CH_W-1:0] flight_ch_r    [META_DEPTH];
  sample_t              flight_sample_r[META_DEPTH];
  logic    [META_W-1:0] flight_wr_r;
  logic    [META_W-1:0] flight_rd_r;
  logic    [  META_W:0] flight_count_r;
  logic                 flight_pop_r;
  logic    [META_W-1:0] flight_next;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flight_wr_r    <= '0;
      flight_rd_r    <= '0;
      flight_count_r <= '0;
      flight_pop_r   <= 1'b0;
    end else begin
      if (i_filt_take) flight_wr_r <= flight_wr_r + 1'b1;
      if (filt_result) flight_rd_r <= flight_rd_r + 1'b1;
      flight_count_r <= flight_count_r + (META_W + 1)'(i_filt_take) - (META_W + 1)'(filt_result);
      flight_pop_r   <= filt_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_filt_take) begin
      flight_ch_r[flight_wr_r]     <= filt_ch_r;
      flight_sample_r[flight_wr_r] <= filt_sample_r;
    end
  end

  assign flight_next = flight_rd_r + 1'b1;

  assign o_d_rd_en[0] = (flight_count_r != '0);
  assign o_d_rd_en[1] = (flight_count_r > (META_W + 1)'(1));
  assign o_d_rd_addr[0] = D_ADDR_W'(SAMPLES * int'(flight_ch_r[flight_rd_r])
                                    + int'(flight_sample_r[flight_rd_r]));
  assign o_d_rd_addr[1] = D_ADDR_W'(SAMPLES * int'(flight_ch_r[flight_next])
                                    + int'(flight_sample_r[flight_next]));

  // ==========================================================================
  // Error and step
  // ==========================================================================

  // stage 1: sum >>> 14, its rounding bit and the d value of the result
  //
  // The array's sum arrives late in the cycle under the port budget, so the
  // rounding of y = (sum + 2^13) >>> 14 is left to the carry of the next
  // stage's difference instead of an adder behind the port.
  logic        [     D_W-1:0] result_d;
  logic                       err_valid_r;
  logic        [    CH_W-1:0] err_ch_r;
  sample_t                    err_sample_r;
  logic signed [Y_FULL_W-2:0] err_y_r;
  logic                       err_round_r;
  logic        [     D_W-1:0] err_d_r;
  logic        [     Q_W-1:0] err_quot;
  logic        [     Z_W-1:0] err_shift;

  assign result_sum = i_mac_sum0;
  assign result_d   = flight_pop_r ? i_d_rd_data[1] : i_d_rd_data[0];

  // stage 2: e = sat16(d - y), and the step factors of the sample
  localparam int DIFF_W = Y_FULL_W + 1;

  logic signed [DIFF_W-1:0] diff;
  lambda_t                  err;

  assign diff = DIFF_W'($signed(err_d_r)) - DIFF_W'(err_y_r) - DIFF_W'(err_round_r);

  always_comb begin
    if (diff[DIFF_W-1:LAMBDA_W-1] == '0 || diff[DIFF_W-1:LAMBDA_W-1] == '1) begin
      err = lambda_t'(diff[LAMBDA_W-1:0]);
    end else begin
      err = diff[DIFF_W-1] ? lambda_t'(16'h8000) : lambda_t'(16'h7fff);
    end
  end

  logic                       step_valid_r;
  logic        [    CH_W-1:0] step_ch_r;
  sample_t                    step_sample_r;
  lambda_t                    step_err_r;
  logic        [     Q_W-1:0] step_quot_r;
  logic        [     Z_W-1:0] step_shift_r;

  // The factors are selected a stage ahead of the product, so that the
  // multiplier starts from flops rather than from the ports.
  assign err_quot  = i_quot[err_sample_r];
  assign err_shift = i_shift[err_sample_r];

  // stage 3: v = q_i * e
  logic                       prod_valid_r;
  logic        [    CH_W-1:0] prod_ch_r;
  sample_t                    prod_sample_r;
  logic signed [STEP_V_W-1:0] prod_r;
  logic        [     Z_W-1:0] prod_shift_r;

  // stage 4: round(v * 2^(z - 24)) as (v * 2^13 + half) >>> (37 - z)
  logic signed [STEP_T_W-1:0] lifted;
  logic        [     Z_W-1:0] right_shift;
  logic signed [STEP_T_W-1:0] half_lsb;
  logic signed [STEP_T_W-1:0] shifted;

  assign lifted      = STEP_T_W'(prod_r) <<< STEP_LIFT;
  assign right_shift = Z_W'(DEN_TOP) - prod_shift_r;
  assign half_lsb    = (right_shift == '0) ? '0 : STEP_T_W'(1) <<< (right_shift - 1'b1);
  assign shifted     = (lifted + half_lsb) >>> right_shift;

  logic                       round_valid_r;
  logic        [    CH_W-1:0] round_ch_r;
  sample_t                    round_sample_r;
  logic signed [STEP_T_W-1:0] round_r;

  // stage 5: g = sat16
  weight_t                    step;

  always_comb begin
    if (round_r[STEP_T_W-1:W_W-1] == '0 || round_r[STEP_T_W-1:W_W-1] == '1) begin
      step = weight_t'(round_r[W_W-1:0]);
    end else begin
      step = round_r[STEP_T_W-1] ? weight_t'(16'h8000) : weight_t'(16'h7fff);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r   <= 1'b0;
      step_valid_r  <= 1'b0;
      prod_valid_r  <= 1'b0;
      round_valid_r <= 1'b0;
    end else begin
      err_valid_r   <= filt_result;
      step_valid_r  <= err_valid_r;
      prod_valid_r  <= step_valid_r;
      round_valid_r <= prod_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    err_ch_r       <= result_tag.ch;
    err_sample_r   <= result_tag.sample;
    err_y_r        <= $signed(result_sum[SUM_W-1:W_FRAC]);
    err_round_r    <= result_sum[W_FRAC-1];
    err_d_r        <= result_d;
    step_ch_r      <= err_ch_r;
    step_sample_r  <= err_sample_r;
    step_err_r     <= err;
    step_quot_r    <= err_quot;
    step_shift_r   <= err_shift;
    prod_ch_r      <= step_ch_r;
    prod_sample_r  <= step_sample_r;
    prod_r         <= $signed({1'b0, step_quot_r}) * step_err_r;
    prod_shift_r   <= step_shift_r;
    round_ch_r     <= prod_ch_r;
    round_sample_r <= prod_sample_r;
    round_r        <= shifted;
  end

  // ==========================================================================
  // Step queue
  // ==========================================================================

  logic    [   CH_W-1:0] queue_ch_r    [QUEUE_DEPTH];
  sample_t               queue_sample_r[QUEUE_DEPTH];
  weight_t               queue_step_r  [QUEUE_DEPTH];
  logic    [QUEUE_W-1:0] queue_wr_r;
  logic    [QUEUE_W-1:0] queue_rd_r;
  logic    [  QUEUE_W:0] queue_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r    <= '0;
      queue_rd_r    <= '0;
      queue_count_r <= '0;
    end else begin
      if (round_valid_r) queue_wr_r <= queue_wr_r + 1'b1;
      if (i_upd_take) queue_rd_r <= queue_rd_r + 1'b1;
      queue_count_r <= queue_count_r + (QUEUE_W + 1)'(round_valid_r) - (QUEUE_W + 1)'(i_upd_take);
    end
  end

  always_ff @(posedge i_clk) begin
    if (round_valid_r) begin
      queue_ch_r[queue_wr_r]     <= round_ch_r;
      queue_sample_r[queue_wr_r] <= round_sample_r;
      queue_step_r[queue_wr_r]   <= step;
    end
  end

  assign o_upd_valid  = (queue_count_r != '0);
  assign o_upd_sample = queue_sample_r[queue_rd_r];
  assign o_upd_step   = queue_step_r[queue_rd_r];

  // ==========================================================================
  // Update beats in flight
  // ==========================================================================

  logic   [  CH_W-1:0] meta_ch_r    [META_DEPTH];
  group_t              meta_group_r [META_DEPTH];
  logic                meta_last_r  [META_DEPTH];
  logic   [META_W-1:0] meta_wr_r;
  logic   [META_W-1:0] meta_rd_r;
  logic   [  META_W:0] meta_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_wr_r    <= '0;
      meta_rd_r    <= '0;
      meta_count_r <= '0;
    end else begin
      if (i_upd_beat) meta_wr_r <= meta_wr_r + 1'b1;
      if (upd_result) meta_rd_r <= meta_rd_r + 1'b1;
      meta_count_r <= meta_count_r + (META_W + 1)'(i_upd_beat) - (META_W + 1)'(upd_result);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_upd_beat) begin
      meta_ch_r[meta_wr_r]    <= queue_ch_r[queue_rd_r];
      meta_group_r[meta_wr_r] <= i_upd_group;
      meta_last_r[meta_wr_r]  <= i_upd_take;
    end
  end

  // ==========================================================================
  // Weight update
  // ==========================================================================

  // (g * x + 2^14) >>> 15 for the taps of one group, added and clamped in
  // the weight store. The lanes arrive late in the cycle under the port
  // budget, so they are registered as x >>> 15 and its rounding bit, and the
  // increment runs behind the flops.
  logic                                write_valid_r;
  logic        [CH_W-1:0]              write_ch_r;
  group_t                              write_group_r;
  logic                                write_last_r;
  logic signed [HALF-1:0][DELTA_W-1:0] write_high_r;
  logic        [HALF-1:0]              write_round_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= upd_result;
    end
  end

  always_ff @(posedge i_clk) begin
    if (upd_result) begin
      write_ch_r    <= meta_ch_r[meta_rd_r];
      write_group_r <= meta_group_r[meta_rd_r];
      write_last_r  <= meta_last_r[meta_rd_r];
      for (int l = 0; l < HALF; l++) begin
        write_high_r[l]  <= i_mac_lane[HALF+l][W_FRAC+DELTA_W:W_FRAC+1];
        write_round_r[l] <= i_mac_lane[HALF+l][W_FRAC];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < HALF; l++) begin
      o_wr_delta[l] = write_high_r[l] + DELTA_W'(write_round_r[l]);
    end
  end

  assign o_wr_en    = write_valid_r;
  assign o_wr_ch    = write_ch_r;
  assign o_wr_group = write_group_r;

  always_comb begin
    pending_clear = '0;
    if (write_valid_r && write_last_r) pending_clear[write_ch_r[$clog2(NUM_CH)-1:0]] = 1'b1;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  step_queue_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    queue_count_r <= (QUEUE_W + 1)'(QUEUE_DEPTH) && !(round_valid_r && !i_upd_take
                     && queue_count_r == (QUEUE_W + 1)'(QUEUE_DEPTH)))
  else $error("step queue overflow");

  update_beats_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_upd_beat && !upd_result && meta_count_r == (META_W + 1)'(META_DEPTH)))
  else $error("more update beats in flight than MAC_LAT allows");

  update_result_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_result |-> meta_count_r != '0)
  else $error("update result without a beat");

  filter_result_in_batch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filt_result |-> run_r)
  else $error("batch filter result outside the batch");

  // The filter read of a pair waits until the last update of the previous
  // pair of its channel has left. The store forwards an update that it
  // applies in the cycle of the read.
  channel_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> !(write_valid_r && write_ch_r == order_ch_r))
  else $error("filter read of a channel being written");

  read_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> rd_req && (!filt_valid_r || i_filt_take))
  else $error("weight read without a request or a free filter slot");

  write_has_pending_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write_valid_r |-> pending_r[write_ch_r[$clog2(NUM_CH)-1:0]])
  else $error("weight write without a pair in flight");

  filter_result_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    filt_result |-> flight_count_r != '0 && result_tag.ch == flight_ch_r[flight_rd_r]
                    && result_tag.sample == flight_sample_r[flight_rd_r])
  else $error("batch filter result out of order");

  filter_pairs_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(i_filt_take && !filt_result && flight_count_r == (META_W + 1)'(META_DEPTH)))
  else $error("more filter pairs in flight than MAC_LAT allows");

  start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r)
  else $error("batch restarted while running");

  // The step factors are read a cycle before the product takes them.
  steps_settled_for_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    step_valid_r |-> step_quot_r == i_quot[step_sample_r] && step_shift_r == i_shift[step_sample_r])
  else $error("normalized step changed between its read and the product");

  // Channels of the pairs in every stage from the filter slot to the write
  // register, with the filter and update beats in the MAC array. The store
  // forwards the update in its own input register, so that stage is left out.
  localparam int CH_IDX_W = $clog2(NUM_CH);

  logic [NUM_CH-1:0] stage_ch;

  always_comb begin
    stage_ch = '0;

    // filter slot and filter beats
    if (filt_valid_r) stage_ch[filt_ch_r[CH_IDX_W-1:0]] = 1'b1;
    for (int n = 0; n < META_DEPTH; n++) begin
      if ((META_W + 1)'(n) < flight_count_r) begin
        stage_ch[flight_ch_r[META_W'(int'(flight_rd_r) + n)][CH_IDX_W-1:0]] = 1'b1;
      end
    end

    // error, step, product and rounding
    if (err_valid_r) stage_ch[err_ch_r[CH_IDX_W-1:0]] = 1'b1;
    if (step_valid_r) stage_ch[step_ch_r[CH_IDX_W-1:0]] = 1'b1;
    if (prod_valid_r) stage_ch[prod_ch_r[CH_IDX_W-1:0]] = 1'b1;
    if (round_valid_r) stage_ch[round_ch_r[CH_IDX_W-1:0]] = 1'b1;

    // step queue and update beats
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      if ((QUEUE_W + 1)'(n) < queue_count_r) begin
        stage_ch[queue_ch_r[QUEUE_W'(int'(queue_rd_r) + n)][CH_IDX_W-1:0]] = 1'b1;
      end
    end
    for (int n = 0; n < META_DEPTH; n++) begin
      if ((META_W + 1)'(n) < meta_count_r) begin
        stage_ch[meta_ch_r[META_W'(int'(meta_rd_r) + n)][CH_IDX_W-1:0]] = 1'b1;
      end
    end

    // write register
    if (write_valid_r) stage_ch[write_ch_r[CH_IDX_W-1:0]] = 1'b1;
  end

  // The filter read of pair (c, i) sees every update of (c, i - 1), so no
  // stage may hold a pair of the channel that is read.
  no_read_of_channel_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    load |-> !stage_ch[order_ch_r[CH_IDX_W-1:0]])
  else $error("filter read of a channel with a pair still in the batch");

`endif
  // verilog_format: on

endmodule

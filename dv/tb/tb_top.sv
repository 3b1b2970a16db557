// ============================================================================
// tb_top.sv : sensor-die testbench with TDC event player
// ============================================================================

module tb_top
  import bk_pkg::*;
#(
    parameter int NUM_CH    = 32,
    parameter int MAC_LANES = 32
);

  // ==========================================================================
  // Parameters
  // ==========================================================================

  localparam int NUM_LANES = NUM_CH + 1;  // lane NUM_CH is the reference
  localparam int PLAY_DEPTH = 32;
  localparam int PLAY_CNT_W = 6;
  localparam int ENTRY_W = 32;  // offset cycles 31:16, timestamp 15:0
  localparam int RESET_CYCLES = 16;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic reset_request;  // deposited by cocotb, held high for the reset length
  logic [4:0] reset_count_r;

  initial begin
    clk = 1'b0;
    forever #7.8125 clk = ~clk;
  end

  initial begin
    reset_request = 1'b0;
    reset_count_r = '0;
    rst_n         = 1'b0;
  end

  // power-on reset, then follow the request
  always @(posedge clk) begin
    if (reset_count_r != RESET_CYCLES[4:0]) begin
      reset_count_r <= reset_count_r + 5'd1;
      rst_n         <= 1'b0;
    end else begin
      rst_n <= !reset_request;
    end
  end

  // ==========================================================================
  // Bus wires
  // ==========================================================================

  logic                  apb_psel;
  logic                  apb_penable;
  logic                  apb_pwrite;
  logic [REG_ADDR_W-1:0] apb_paddr;
  logic [          31:0] apb_pwdata;
  logic [           3:0] apb_pstrb;
  logic [           2:0] apb_pprot;
  logic [          31:0] apb_prdata;
  logic                  apb_pready;
  logic                  apb_pslverr;

  logic                  axis_tvalid;
  logic [          63:0] axis_tdata;
  logic                  axis_tlast;
  logic                  dut_tvalid;
  logic                  dut_tready;

  logic                  laser_trig;
  logic [     COL_W-1:0] column;
  logic                  irq;

  initial begin
    apb_psel    = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite  = 1'b0;
    apb_paddr   = '0;
    apb_pwdata  = '0;
    apb_pstrb   = '0;
    apb_pprot   = '0;
  end

  // ==========================================================================
  // TDC event player
  // ==========================================================================

  // Shot lists are written by cocotb into stim_* while the previous list
  // plays. Every trigger copies them into play_*; an entry with offset 0 is
  // driven in the trigger cycle itself, straight from stim_*.
  logic [NUM_LANES-1:0][PLAY_DEPTH-1:0][ENTRY_W-1:0] stim_events;
  logic [NUM_LANES-1:0][PLAY_CNT_W-1:0]              stim_count;
  logic [NUM_LANES-1:0]                              force_valid;
  logic [NUM_LANES-1:0][      TS_W-1:0]              force_time;

  logic [NUM_LANES-1:0][PLAY_DEPTH-1:0][ENTRY_W-1:0] play_events_r;
  logic [NUM_LANES-1:0][PLAY_CNT_W-1:0]              play_count_r;
  logic [NUM_LANES-1:0][PLAY_CNT_W-1:0]              play_head_r;
  logic [         15:0]                              play_cycle_r;
  logic [         31:0]                              cycle_count_r;

  logic [NUM_LANES-1:0]                              lane_valid;
  logic [NUM_LANES-1:0][      TS_W-1:0]              lane_time;
  logic [NUM_LANES-1:0]                              lane_from_stim;

  initial begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      stim_events[lane] = '0;
    end
    stim_count  = '0;
    force_valid = '0;
    force_time  = '0;
  end

  // lane drive
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [ENTRY_W-1:0] head;
      head                 = '0;
      lane_valid[lane]     = 1'b0;
      lane_time[lane]      = '0;
      lane_from_stim[lane] = 1'b0;
      if (laser_trig) begin
        head = stim_events[lane][0];
        if (stim_count[lane] != '0 && head[31:16] == 16'd0) begin
          lane_valid[lane]     = 1'b1;
          lane_time[lane]      = head[15:0];
          lane_from_stim[lane] = 1'b1;
        end
      end else if (play_head_r[lane] < play_count_r[lane]) begin
        head = play_events_r[lane][play_head_r[lane]];
        if (head[31:16] == play_cycle_r) begin
          lane_valid[lane] = 1'b1;
          lane_time[lane]  = head[15:0];
        end
      end
      if (force_valid[lane]) begin
        lane_valid[lane] = 1'b1;
        lane_time[lane]  = force_time[lane];
      end
    end
  end

  // list swap and advance
  always @(posedge clk) begin
    if (!rst_n) begin
      play_count_r <= '0;
      play_head_r  <= '0;
      play_cycle_r <= '0;
    end else if (laser_trig) begin
      play_events_r <= stim_events;
      play_count_r  <= stim_count;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        play_head_r[lane] <= lane_from_stim[lane] ? PLAY_CNT_W'(1) : '0;
      end
      play_cycle_r <= 16'd1;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_valid[lane] && !force_valid[lane]) begin
          play_head_r[lane] <= play_head_r[lane] + PLAY_CNT_W'(1);
        end
      end
      if (play_cycle_r != 16'hFFFF) begin
        play_cycle_r <= play_cycle_r + 16'd1;
      end
    end
  end

  // free-running, so monitor cycle numbers survive a reset
  initial cycle_count_r = '0;
  always @(posedge clk) cycle_count_r <= cycle_count_r + 32'd1;

  // port mapping
  logic [     NUM_CH-1:0] tdc_valid;
  logic [TS_W*NUM_CH-1:0] tdc_time;
  logic                   ref_valid;
  logic [       TS_W-1:0] ref_time;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      tdc_valid[ch]           = lane_valid[ch];
      tdc_time[TS_W*ch+:TS_W] = lane_time[ch];
    end
    ref_valid = lane_valid[NUM_CH];
    ref_time  = lane_time[NUM_CH];
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  bk_dtof_sensor #(
      .NUM_CH   (NUM_CH),
      .MAC_LANES(MAC_LANES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_tdc_valid  (tdc_valid),
      .i_tdc_time   (tdc_time),
      .i_ref_valid  (ref_valid),
      .i_ref_time   (ref_time),
      .o_laser_trig (laser_trig),
      .o_column     (column),
      .i_psel       (apb_psel),
      .i_penable    (apb_penable),
      .i_pwrite     (apb_pwrite),
      .i_paddr      (apb_paddr),
      .i_pwdata     (apb_pwdata),
      .i_pstrb      (apb_pstrb),
      .i_pprot      (apb_pprot),
      .o_prdata     (apb_prdata),
      .o_pready     (apb_pready),
      .o_pslverr    (apb_pslverr),
      .o_axis_tvalid(dut_tvalid),
      .i_axis_tready(dut_tready),
      .o_axis_tdata (axis_tdata),
      .o_axis_tlast (axis_tlast),
      .o_irq        (irq)
  );

  // ==========================================================================
  // Random backpressure
  // ==========================================================================

  // The sink sees tvalid masked by the same gate that lowers tready, so both
  // sides agree on every transfer while the random draw stays out of Python.
  logic [ 7:0] bp_level;  // tready low when the draw is below this, 0 never
  logic [15:0] bp_seed;
  logic        bp_hold;   // tready held low
  logic [ 7:0] bp_level_r;
  logic        bp_hold_r;
  logic [15:0] bp_lfsr_r;
  logic        bp_gate;

  initial begin
    bp_level  = '0;
    bp_seed   = 16'h1;
    bp_hold   = 1'b0;
    bp_lfsr_r = 16'h1;
  end

  // Python writes land between edges, so they are registered here to change
  // at an edge like every other input the sink samples.
  always @(posedge clk) begin
    bp_level_r <= bp_level;
    bp_hold_r  <= bp_hold;
  end

  always @(posedge clk) begin
    if (bp_lfsr_r == 16'h0) begin
      bp_lfsr_r <= bp_seed | 16'h1;
    end else begin
      bp_lfsr_r <= {bp_lfsr_r[14:0], bp_lfsr_r[15] ^ bp_lfsr_r[13] ^ bp_lfsr_r[12] ^ bp_lfsr_r[10]};
    end
  end

  assign bp_gate     = !bp_hold_r && ((bp_lfsr_r[7:0] ^ bp_lfsr_r[15:8]) >= bp_level_r);
  assign dut_tready  = bp_gate;
  assign axis_tvalid = dut_tvalid && bp_gate;

  // The sink has no tready of its own and sees tvalid only in cycles that
  // transfer a beat, and its clock runs only in those cycles. A sink that
  // sleeps on tvalid would wake one edge late when no other Python waits on
  // the clock, and lose the first beat of a column.
  logic axis_clk;

  assign axis_clk = clk && axis_tvalid;

  // ==========================================================================
  // Monitor taps
  // ==========================================================================

  // sequencer
  logic      mon_seq_shot_start;
  shot_t     mon_seq_shot;
  logic      mon_col_done;
  col_info_t mon_col_info;
  logic      mon_col_boundary;

  assign mon_seq_shot_start = u_dut.u_core.u_seq.o_shot_start;
  assign mon_seq_shot       = u_dut.u_core.u_seq.o_shot;
  assign mon_col_done       = u_dut.u_core.u_seq.o_col_done;
  assign mon_col_info       = u_dut.u_core.u_seq.o_col_info;
  assign mon_col_boundary   = u_dut.u_core.u_seq.o_col_boundary;

  // ingress
  logic                mon_ing_shot_start;
  shot_t               mon_ing_shot;
  logic   [NUM_CH-1:0] mon_offer_valid;
  offer_t [NUM_CH-1:0] mon_offer;

  assign mon_ing_shot_start = u_dut.u_core.u_ingress.o_shot_start;
  assign mon_ing_shot       = u_dut.u_core.u_ingress.o_shot;
  assign mon_offer_valid    = u_dut.u_core.u_ingress.o_offer_valid;
  assign mon_offer          = u_dut.u_core.u_ingress.o_offer;

  // admission, one pair of streams per engine
  logic  [1:0] mon_upd_valid;
  hupd_t [1:0] mon_upd;
  logic  [1:0] mon_tr_valid;
  hupd_t [1:0] mon_tr;

  assign mon_upd_valid[0] = u_dut.u_core.g_engine[0].u_admit.o_upd_valid;
  assign mon_upd[0]       = u_dut.u_core.g_engine[0].u_admit.o_upd;
  assign mon_tr_valid[0]  = u_dut.u_core.g_engine[0].u_admit.o_tr_valid;
  assign mon_tr[0]        = u_dut.u_core.g_engine[0].u_admit.o_tr;
  assign mon_upd_valid[1] = u_dut.u_core.g_engine[1].u_admit.o_upd_valid;
  assign mon_upd[1]       = u_dut.u_core.g_engine[1].u_admit.o_upd;
  assign mon_tr_valid[1]  = u_dut.u_core.g_engine[1].u_admit.o_tr_valid;
  assign mon_tr[1]        = u_dut.u_core.g_engine[1].u_admit.o_tr;

  // bank read stream
  logic     mon_rd_fire;
  rd_beat_t mon_rd_beat;

  assign mon_rd_fire = u_dut.u_core.u_dsp.o_valid && u_dut.u_core.u_dsp.i_ready;
  assign mon_rd_beat = u_dut.u_core.u_dsp.o_beat;

  // range estimator records
  logic        mon_rec_valid;
  logic [ 1:0] mon_rec_kind;
  logic [63:0] mon_rec_data;

  assign mon_rec_valid = u_dut.u_core.u_range.o_rec_valid;
  assign mon_rec_kind  = u_dut.u_core.u_range.o_rec_kind;
  assign mon_rec_data  = u_dut.u_core.u_range.o_rec_data;

  // zoom plans at the peak detector and at ingress
  localparam int CH_IDX_W = $clog2(NUM_CH);

  pk_item_t                          mon_pk_item;
  zplan_t   [       1:0][NUM_CH-1:0] mon_pk_plans;
  zplan_t   [       1:0][NUM_CH-1:0] mon_ing_plans;
  logic                              mon_plan_valid;
  job_t                              mon_plan_job;
  zplan_t                            mon_plan;
  zplan_t   [NUM_CH-1:0]             mon_zoom_plans;

  assign mon_pk_item = u_dut.u_core.u_peak.o_item;
  assign mon_pk_plans = u_dut.u_core.u_peak.o_plan;
  assign mon_ing_plans = u_dut.u_core.u_ingress.i_plan;
  assign mon_plan_job = mon_pk_item.job;
  assign mon_zoom_plans = mon_ing_plans[mon_seq_shot.bank];

  // A coarse job writes its plan before its first item, so the plan is read
  // with the job end item, which every job sends, dropped or not.
  assign mon_plan_valid = u_dut.u_core.u_peak.o_item_valid && u_dut.u_core.u_peak.i_item_ready
                        && mon_pk_item.kind == ITEM_JOB_END && mon_plan_job.kind == JOB_COARSE;
  assign mon_plan = mon_pk_plans[mon_plan_job.bank][mon_plan_job.ch[CH_IDX_W-1:0]];

  // last beat of a column at the stream port
  logic mon_axis_last;

  assign mon_axis_last = axis_tvalid && dut_tready && axis_tlast;

  // ==========================================================================
  // Monitor log
  // ==========================================================================

  // The busy taps are written here once per cycle and read by Python in
  // batches. Python owns the read pointer and is woken when the ring is
  // nearly full, so a cycle's entry is never overwritten before it is read.
  localparam int LOG_DEPTH = 64;
  localparam int LOG_ADDR_W = 6;
  localparam int LOG_PTR_W = 16;
  localparam int LOG_DRAIN = LOG_DEPTH - 8;
  localparam int LOG_W = NUM_CH * $bits(offer_t) + NUM_CH + 4 * $bits(hupd_t) + 4
                       + $bits(rd_beat_t) + 1 + 32;

  logic [    LOG_W-1:0] mon_log       [LOG_DEPTH];
  logic [    LOG_W-1:0] log_entry;
  logic                 log_push;
  logic [LOG_PTR_W-1:0] log_level;
  logic [LOG_PTR_W-1:0] mon_log_wr_r;
  logic [LOG_PTR_W-1:0] mon_log_rd;  // deposited by cocotb after each read
  logic                 mon_log_lost_r;

  assign log_entry = {
    mon_offer,
    mon_offer_valid,
    mon_tr,
    mon_tr_valid,
    mon_upd,
    mon_upd_valid,
    mon_rd_beat,
    mon_rd_fire,
    cycle_count_r
  };
  assign log_push = rst_n && ((|mon_offer_valid) || (|mon_upd_valid) || (|mon_tr_valid)
                             || mon_rd_fire);
  assign log_level = mon_log_wr_r - mon_log_rd;

  initial begin
    mon_log_wr_r   = '0;
    mon_log_rd     = '0;
    mon_log_lost_r = 1'b0;
  end

  always @(posedge clk) begin
    if (log_push) begin
      if (log_level == LOG_PTR_W'(LOG_DEPTH)) begin
        mon_log_lost_r <= 1'b1;
      end else begin
        mon_log[mon_log_wr_r[LOG_ADDR_W-1:0]] <= log_entry;
        mon_log_wr_r                          <= mon_log_wr_r + LOG_PTR_W'(1);
      end
    end
  end

  // rare taps in one word, bit 0 first
  logic [8:0] mon_events;

  assign mon_events = {
    mon_plan_valid,
    mon_axis_last,
    mon_rec_valid,
    mon_col_done,
    mon_seq_shot_start,
    laser_trig,
    apb_psel && apb_penable && apb_pwrite,
    mon_col_boundary,
    !rst_n
  };

  // wakes the Python monitor for a rare tap or a nearly full log
  logic mon_active;

  assign mon_active = (|mon_events) || (log_level >= LOG_PTR_W'(LOG_DRAIN)) || mon_log_lost_r;

  // ==========================================================================
  // APB host clock
  // ==========================================================================

  // The APB host waits on every edge of its clock while idle, so its clock
  // runs only while a transfer is requested or under way. The enable is
  // latched in the low phase to keep the gated clock free of glitches.
  logic apb_clk;
  logic apb_clk_request;  // deposited by cocotb around each transfer
  logic apb_clk_on;

  initial apb_clk_request = 1'b0;

  always_latch begin
    if (!clk) begin
      apb_clk_on = apb_clk_request || apb_psel;
    end
  end

  assign apb_clk = clk && apb_clk_on;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // AXI4-Stream payload holds under backpressure
  property p_axis_stable;
    @(posedge clk) disable iff (!rst_n) dut_tvalid && !dut_tready |=> dut_tvalid && $stable(
        axis_tdata
    ) && $stable(
        axis_tlast
    );
  endproperty
  a_axis_stable :
  assert property (p_axis_stable);

  // no wait states on APB but one for a read that comes out of reset
  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !(apb_pwrite == 1'b0 && $past(!rst_n)) |-> apb_pready);

  a_apb_reset_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && !apb_pready |=> apb_pready);

  // trigger is a single-cycle pulse at least a shot apart
  a_trig_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) laser_trig |=> !laser_trig);

  // column address moves only with a trigger, and after a reset of one cycle
  // the previous cycle still holds the column from before the reset
  a_column_with_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !laser_trig |-> $stable(column));

  // the monitor log is read before it fills
  a_log_room :
  assert property (@(posedge clk) !(log_push && log_level == LOG_PTR_W'(LOG_DEPTH)));

  // outputs quiet during reset
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (reset_count_r < 5'd3) !rst_n && $past(
      !rst_n
  ) |-> !dut_tvalid && !laser_trig && !apb_pready);

endmodule

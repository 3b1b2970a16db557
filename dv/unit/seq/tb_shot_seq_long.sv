// ============================================================================
// tb_shot_seq_long.sv : shot sequencer wrapper for long runs
// ============================================================================

module tb_shot_seq_long
  import bk_pkg::*;
#(
    parameter int MIN_INTERVAL = RATE_MIN_INTERVAL,
    parameter int BUCKET_DEPTH = RATE_BUCKET_DEPTH,
    parameter int REFILL_CYC   = RATE_REFILL_CYC,

    localparam int EV_W    = 12,
    localparam int EV_BITS = 32 + 2 + 8 + 8 + 1 + $bits(shot_t) + $bits(col_info_t) + EV_W + 32
) (
    output logic                   o_clk,
    input  logic                   i_rst_n,
    input  logic     [       31:0] i_enable_at,
    input  logic     [       31:0] i_stop_at,
    input  logic     [       31:0] i_abort_at,
    input  logic     [       15:0] i_clear_delay,
    input  logic                   i_dither_en,
    input  logic     [       15:0] i_dither_seed,
    input  seq_ctx_t [NUM_CTX-1:0] i_ctx,
    input  logic     [  CTX_W-1:0] i_ctx_cur,

    output logic               o_event,
    output logic [EV_BITS-1:0] o_ev
);

  // ==========================================================================
  // Event flags
  // ==========================================================================

  localparam int EV_STROBE = 0;
  localparam int EV_TRIG = 1;
  localparam int EV_SHOT = 2;
  localparam int EV_DONE = 3;
  localparam int EV_OVERRUN = 4;
  localparam int EV_STOPPED = 5;
  localparam int EV_LOST = 6;
  localparam int EV_STOP = 7;
  localparam int EV_ABORT = 8;
  localparam int EV_RISE0 = 9;
  localparam int EV_RISE1 = 10;
  localparam int EV_STATE = 11;

  // ==========================================================================
  // Clock
  // ==========================================================================

  // The clock runs inside the simulator, so an edge without an event makes
  // no call into Python.
  logic clk;

  initial clk = 1'b0;
  always #5 clk = !clk;

  assign o_clk = clk;

  // ==========================================================================
  // Cycle count and commands
  // ==========================================================================

  // Cycle 1 is the first cycle after reset, as in the cycle-driven bench,
  // so the rate model counts its refill ticks from the same origin.
  logic [31:0] cycle_r;

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 32'd1;
    end
  end

  logic enable;
  logic stop;
  logic abort;

  assign enable = i_rst_n && (cycle_r == i_enable_at);
  assign stop   = i_rst_n && (cycle_r == i_stop_at);
  assign abort  = i_rst_n && (cycle_r == i_abort_at);

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  logic       [NUM_CTX-1:0] ctx_busy;
  logic                     col_boundary;
  logic                     laser_trig;
  logic       [  COL_W-1:0] column;
  logic                     shot_start;
  shot_t                    shot;
  logic                     acq_bank;
  logic                     col_done;
  col_info_t                col_info;
  seq_state_e               state;
  logic       [CNT32_W-1:0] idle_cycles;
  logic                     overrun;
  logic                     stopped;
  logic                     lost_valid;
  logic       [        1:0] lost_count;
  logic                     init_done_r;
  logic       [        1:0] cleared_r;

  bk_shot_seq #(
      .MIN_INTERVAL(MIN_INTERVAL),
      .BUCKET_DEPTH(BUCKET_DEPTH),
      .REFILL_CYC  (REFILL_CYC)
  ) u_dut (
      .i_clk         (clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (enable),
      .i_stop        (stop),
      .i_abort       (abort),
      .i_dither_en   (i_dither_en),
      .i_dither_seed (i_dither_seed),
      .i_ctx         (i_ctx),
      .i_ctx_cur     (i_ctx_cur),
      .o_ctx_busy    (ctx_busy),
      .o_col_boundary(col_boundary),
      .i_init_done   (init_done_r),
      .i_bank_clear  (cleared_r),
      .o_laser_trig  (laser_trig),
      .o_column      (column),
      .o_shot_start  (shot_start),
      .o_shot        (shot),
      .o_acq_bank    (acq_bank),
      .o_col_done    (col_done),
      .o_col_info    (col_info),
      .o_state       (state),
      .o_idle_cycles (idle_cycles),
      .o_overrun     (overrun),
      .o_stopped     (stopped),
      .o_lost_valid  (lost_valid),
      .o_lost_count  (lost_count)
  );

  // ==========================================================================
  // Bank clear model
  // ==========================================================================

  // A bank reads cleared again i_clear_delay cycles after the col_done of its
  // period and drops its flag in the cycle after the first trigger into it,
  // the rule that the cycle-driven bench applies from Python.
  logic [ 1:0] pending_r;
  logic [31:0] clear_at_r [2];
  logic [ 1:0] rise_r;
  logic [ 1:0] fire;
  logic [ 1:0] pending;
  logic [31:0] target     [2];
  logic [ 1:0] first_into;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      first_into[bank] = shot_start && shot.live && shot.first && (shot.bank == bank[0]);
      if (col_done && (col_info.bank == bank[0])) begin
        target[bank]  = cycle_r + 32'(i_clear_delay);
        pending[bank] = 1'b1;
      end else begin
        target[bank]  = clear_at_r[bank];
        pending[bank] = pending_r[bank];
      end
      fire[bank] = pending[bank] && (target[bank] <= cycle_r + 32'd1);
    end
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      cleared_r   <= 2'b11;
      pending_r   <= '0;
      rise_r      <= '0;
      clear_at_r  <= '{default: '0};
    end else begin
      init_done_r <= 1'b1;
      rise_r      <= fire;
      for (int bank = 0; bank < 2; bank++) begin
        if (fire[bank]) begin
          cleared_r[bank] <= 1'b1;
        end else if (first_into[bank]) begin
          cleared_r[bank] <= 1'b0;
        end
        pending_r[bank]  <= pending[bank] && !fire[bank];
        clear_at_r[bank] <= target[bank];
      end
    end
  end

  // ==========================================================================
  // Event snapshot
  // ==========================================================================

  // Every cycle with an event is copied into one word and toggles o_event,
  // so Python wakes only for those cycles and reads one signal. The first
  // cycle after reset is always copied, and a heartbeat every 65,536 cycles
  // lets Python check its time limits in quiet stretches.
  seq_state_e            state_r;
  logic       [EV_W-1:0] flags;
  logic                  active;

  assign flags[EV_STROBE] = col_boundary;
  assign flags[EV_TRIG] = laser_trig;
  assign flags[EV_SHOT] = shot_start;
  assign flags[EV_DONE] = col_done;
  assign flags[EV_OVERRUN] = overrun;
  assign flags[EV_STOPPED] = stopped;
  assign flags[EV_LOST] = lost_valid;
  assign flags[EV_STOP] = stop;
  assign flags[EV_ABORT] = abort;
  assign flags[EV_RISE0] = rise_r[0];
  assign flags[EV_RISE1] = rise_r[1];
  assign flags[EV_STATE] = (state != state_r);

  assign active = i_rst_n && ((flags != '0) || (cycle_r == 32'd1) || (cycle_r[15:0] == 16'd0));

  always_ff @(posedge clk) begin
    state_r <= state;
  end

  always_ff @(posedge clk) begin
    if (!i_rst_n) begin
      o_event <= 1'b0;
      o_ev    <= '0;
    end else if (active) begin
      o_event <= !o_event;
      o_ev <= {
        idle_cycles, lost_count, 8'(state), 8'(column), acq_bank, shot, col_info, flags, cycle_r
      };
    end
  end

endmodule

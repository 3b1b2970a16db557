// ============================================================================
// bk_seq_rate.sv : per-column shot-rate limiter
// ============================================================================

module bk_seq_rate
  import bk_pkg::*;
#(
    parameter int MIN_INTERVAL = RATE_MIN_INTERVAL,
    parameter int BUCKET_DEPTH = RATE_BUCKET_DEPTH,
    parameter int REFILL_CYC   = RATE_REFILL_CYC
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_fire,
    input  logic [   COL_W-1:0] i_fire_col,
    output logic [COLS_MAX-1:0] o_ready_now,
    output logic [COLS_MAX-1:0] o_ready_soon
);

  localparam int GAP_W = $clog2(MIN_INTERVAL + 1);
  localparam int TOKEN_W = $clog2(BUCKET_DEPTH + 1);
  localparam int REFILL_W = $clog2(REFILL_CYC);

  // A trigger decided in cycle c fires in c + 1, and a boundary decided in
  // c fires in c + 3, so the interval counters are compared against these.
  localparam int NOW_SLACK = 1;
  localparam int SOON_SLACK = 3;

  // A boundary decided in c binds in c + 2, so a refill tick in c or c + 1
  // has filled an empty bucket by the bind.
  localparam int SOON_TICKS = SOON_SLACK - NOW_SLACK;

  // ==========================================================================
  // Refill tick
  // ==========================================================================

  logic [REFILL_W-1:0] refill_r;
  logic                refill_tick;
  logic                refill_soon;

  assign refill_tick = (refill_r == REFILL_W'(REFILL_CYC - 1));
  assign refill_soon = (refill_r >= REFILL_W'(REFILL_CYC - SOON_TICKS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refill_r <= '0;
    end else if (refill_tick) begin
      refill_r <= '0;
    end else begin
      refill_r <= refill_r + 1'b1;
    end
  end

  // ==========================================================================
  // Interval counters and token buckets
  // ==========================================================================

  logic [COLS_MAX-1:0][  GAP_W-1:0] wait_r;
  logic [COLS_MAX-1:0][TOKEN_W-1:0] token_r;

  for (genvar col = 0; col < COLS_MAX; col++) begin : g_col
    logic hit;
    logic token_soon;

    assign hit = i_fire && (i_fire_col == COL_W'(col));
    assign token_soon = (token_r[col] != '0) || refill_soon;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wait_r[col]  <= '0;
        token_r[col] <= TOKEN_W'(BUCKET_DEPTH);
      end else begin
        if (hit) begin
          wait_r[col] <= GAP_W'(MIN_INTERVAL);
        end else if (wait_r[col] != '0) begin
          wait_r[col] <= wait_r[col] - 1'b1;
        end

        if (hit && !(refill_tick && token_r[col] != TOKEN_W'(BUCKET_DEPTH))) begin
          token_r[col] <= token_r[col] - 1'b1;
        end else if (!hit && refill_tick && token_r[col] != TOKEN_W'(BUCKET_DEPTH)) begin
          token_r[col] <= token_r[col] + 1'b1;
        end
      end
    end

    assign o_ready_now[col]  = (wait_r[col] <= GAP_W'(NOW_SLACK)) && (token_r[col] != '0);
    assign o_ready_soon[col] = (wait_r[col] <= GAP_W'(SOON_SLACK)) && token_soon;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_fire_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fire |-> o_ready_now[i_fire_col]);
  a_bucket_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    token_r[i_fire_col] <= TOKEN_W'(BUCKET_DEPTH));
`endif

endmodule

// ============================================================================
// bk_div.sv : sequential restoring divider, one quotient bit per cycle
// ============================================================================

module bk_div #(
    parameter int NUM_W = 32,
    parameter int DEN_W = 24,
    parameter int QUO_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_start,
    input  logic [NUM_W-1:0] i_num,
    input  logic [DEN_W-1:0] i_den,
    output logic             o_busy,

    output logic             o_done,
    output logic [QUO_W-1:0] o_quo
);

  // The caller keeps num < den * 2^QUO_W, so the partial remainder stays
  // below den and a trial below 2 * den.
  localparam int REM_W = DEN_W + 1;
  localparam int CNT_W = $clog2(QUO_W + 1);

  logic [DEN_W-1:0] rem_r;
  logic [NUM_W-1:0] num_r;
  logic [DEN_W-1:0] den_r;
  logic [QUO_W-1:0] quo_r;
  logic [CNT_W-1:0] count_r;
  logic             busy_r;
  logic             done_r;

  logic [REM_W-1:0] trial;
  logic [  REM_W:0] diff;
  logic             fits;

  // shift the next numerator bit in, then try a subtraction
  assign trial = {rem_r, num_r[NUM_W-1]};
  assign diff  = {1'b0, trial} - {2'b00, den_r};
  assign fits  = !diff[REM_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rem_r   <= '0;
      num_r   <= '0;
      den_r   <= '0;
      quo_r   <= '0;
      count_r <= '0;
      busy_r  <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      done_r <= 1'b0;

      if (i_start && !busy_r) begin
        // bits above the quotient width are known to stay below den
        rem_r   <= DEN_W'(i_num >> QUO_W);
        num_r   <= i_num << (NUM_W - QUO_W);
        den_r   <= i_den;
        quo_r   <= '0;
        count_r <= CNT_W'(QUO_W);
        busy_r  <= 1'b1;
      end else if (busy_r) begin
        rem_r   <= fits ? diff[DEN_W-1:0] : trial[DEN_W-1:0];
        num_r   <= num_r << 1;
        quo_r   <= {quo_r[QUO_W-2:0], fits};
        count_r <= count_r - 1'b1;
        if (count_r == CNT_W'(1)) begin
          busy_r <= 1'b0;
          done_r <= 1'b1;
        end
      end
    end
  end

  assign o_busy = busy_r;
  assign o_done = done_r;
  assign o_quo  = quo_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (QUO_W >= 2 && QUO_W <= NUM_W)
    else $fatal(1, "bk_div: quotient width %0d out of range", QUO_W);
  end

  // the caller's bound: the quotient fits
  a_quotient_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start && !busy_r |-> (i_num >> QUO_W) < NUM_W'(i_den) && i_den != '0);

  // a start while busy is not taken
  a_no_start_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> !i_start);
`endif

endmodule

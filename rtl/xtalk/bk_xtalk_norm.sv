// ============================================================================
// bk_xtalk_norm.sv : NLMS step normalization with a restoring divider
// ============================================================================

module bk_xtalk_norm
  import bk_pkg::*;
  import bk_xtalk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_start,
    input logic [  XT_R_W-1:0] i_range,
    input logic [    MU_W-1:0] i_mu,
    input logic [   EPS_W-1:0] i_eps,
    input logic [ENERGY_W-1:0] i_energy[SAMPLES],

    output logic           o_busy,
    output logic [Q_W-1:0] o_quot [SAMPLES],
    output logic [Z_W-1:0] o_shift[SAMPLES]
);

  // ==========================================================================
  // Sequence
  // ==========================================================================

  typedef enum logic [1:0] {
    NORM_IDLE   = 2'd0,
    NORM_DETECT = 2'd1,
    NORM_ALIGN  = 2'd2,
    NORM_DIVIDE = 2'd3
  } norm_state_e;

  localparam int BIT_W = 5;
  localparam logic [BIT_W-1:0] TOP_BIT = BIT_W'(unsigned'(Q_W - 1));

  norm_state_e             state_r;
  sample_t                 sample_r;
  logic        [BIT_W-1:0] bit_r;
  logic        [DEN_W-1:0] den_r;
  logic        [  Z_W-1:0] shift_r;
  logic        [ DN_W-1:0] divisor_r;
  logic        [REM_W-1:0] rem_r;
  logic        [  Q_W-2:0] quot_r;
  logic                    last_sample;

  assign last_sample = ({1'b0, sample_r} + 1'b1) >= i_range;
  assign o_busy      = (state_r != NORM_IDLE);

  // ==========================================================================
  // Denominator and leading one
  // ==========================================================================

  logic [DEN_W-1:0] den;
  logic [  Z_W-1:0] lead_shift;
  // bits below the divisor field are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEN_W-1:0] den_aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ MU_W-1:0] mu;
  logic [EPS_W-1:0] eps;

  always_comb begin
    if (i_mu == '0) begin
      mu = MU_W'(1);
    end else if (i_mu > MU_MAX) begin
      mu = MU_MAX;
    end else begin
      mu = i_mu;
    end
  end


  assign eps = (i_eps == '0) ? EPS_W'(1) : i_eps;
  assign den = DEN_W'(i_energy[sample_r]) + (DEN_W'(eps) << 8);

  always_comb begin
    lead_shift = '0;
    for (int b = 0; b <= DEN_TOP; b++) begin
      if (den[b]) begin
        lead_shift = Z_W'(unsigned'(DEN_TOP - b));
      end
    end
  end

  assign den_aligned = den_r << shift_r;

  // ==========================================================================
  // Restoring divider
  // ==========================================================================

  // The dividend is mu * 2^16. Its bits above the quotient width start the
  // remainder, which is below the divisor because dn_i is at least 2^15.
  logic [REM_W-1:0] rem_trial;
  logic [REM_W-1:0] rem_next;
  logic             quot_bit;
  logic             dividend_bit;

  assign dividend_bit = (bit_r == TOP_BIT) ? mu[0] : 1'b0;
  assign rem_trial    = {rem_r[REM_W-2:0], dividend_bit};
  assign quot_bit     = (rem_trial >= REM_W'(divisor_r));
  assign rem_next     = quot_bit ? rem_trial - REM_W'(divisor_r) : rem_trial;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= NORM_IDLE;
      sample_r <= '0;
      bit_r    <= '0;
    end else begin
      unique case (state_r)
        NORM_IDLE: begin
          if (i_start && i_range != '0) begin
            state_r  <= NORM_DETECT;
            sample_r <= '0;
          end
        end
        NORM_DETECT: state_r <= NORM_ALIGN;
        NORM_ALIGN: begin
          state_r <= NORM_DIVIDE;
          bit_r   <= TOP_BIT;
        end
        NORM_DIVIDE: begin
          if (bit_r == '0) begin
            state_r  <= last_sample ? NORM_IDLE : NORM_DETECT;
            sample_r <= sample_r + 1'b1;
          end else begin
            bit_r <= bit_r - 1'b1;
          end
        end
        default: state_r <= NORM_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    unique case (state_r)
      NORM_DETECT: begin
        den_r   <= den;
        shift_r <= lead_shift;
      end
      NORM_ALIGN: begin
        divisor_r <= den_aligned[DEN_TOP-:DN_W];
        rem_r     <= REM_W'(mu >> 1);
        quot_r    <= '0;
      end
      NORM_DIVIDE: begin
        rem_r  <= rem_next;
        quot_r <= {quot_r[Q_W-3:0], quot_bit};
      end
      default: ;
    endcase
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  logic [Q_W-1:0] quot_r_arr [SAMPLES];
  logic [Z_W-1:0] shift_r_arr[SAMPLES];

  always_ff @(posedge i_clk) begin
    if (state_r == NORM_DIVIDE && bit_r == '0) begin
      quot_r_arr[sample_r]  <= {quot_r, quot_bit};
      shift_r_arr[sample_r] <= shift_r;
    end
  end

  assign o_quot  = quot_r_arr;
  assign o_shift = shift_r_arr;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  divisor_normalized :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == NORM_DIVIDE |-> divisor_r[DN_W-1])
  else $error("dn_i below 2^15");

  remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == NORM_DIVIDE |-> rem_r < REM_W'(divisor_r))
  else $error("divider remainder out of range");

  start_only_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == NORM_IDLE)
  else $error("normalization restarted while running");

  range_in_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_busy |-> int'(i_range) <= XT_R_MAX)
  else $error("range above 32 reached the normalization");
`endif
  // verilog_format: on

endmodule

// ============================================================================
// bk_mac_arb.sv : two-client access to the MAC array
// ============================================================================

module bk_mac_arb
  import bk_pkg::*;
  import bk_mac_pkg::*;
#(
    parameter int LANES = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // client beats, client 1 first
    input  logic        [MAC_CLIENTS-1:0]                         i_valid,
    output logic        [MAC_CLIENTS-1:0]                         o_ready,
    input  mac_ctl_t    [MAC_CLIENTS-1:0]                         i_ctl,
    input  logic signed [MAC_CLIENTS-1:0][LANES-1:0][MAC_A_W-1:0] i_a,
    input  logic signed [MAC_CLIENTS-1:0][LANES-1:0][MAC_A_W-1:0] i_b,

    // results, routed to the client that issued the beat
    output logic        [MAC_CLIENTS-1:0][MAC_HALVES-1:0] o_valid,
    output logic        [  MAC_TAG_W-1:0]                 o_tag,
    output logic signed [      LANES-1:0][ MAC_ACC_W-1:0] o_lane,
    output logic signed [ MAC_HALVES-1:0][ MAC_SUM_W-1:0] o_sum
);

  // ==========================================================================
  // Grant
  // ==========================================================================

  // A client owns the array from a beat with a first bit until every half it
  // opened has been closed, so a folded result is never split.
  logic                      owner_r;
  logic     [MAC_HALVES-1:0] open_r;
  logic                      locked;
  logic                      grant;
  logic                      take;
  mac_ctl_t                  ctl;

  assign locked = (open_r != '0);
  assign grant  = locked ? owner_r : i_valid[1];
  assign take   = i_valid[grant];
  assign ctl    = i_ctl[grant];

  // no beat is taken while the array is in reset
  always_comb begin
    o_ready = '0;
    o_ready[grant] = i_rst_n;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= 1'b0;
      open_r  <= '0;
    end else if (take) begin
      owner_r <= grant;
      open_r  <= (open_r | ctl.first) & ~ctl.last;
    end
  end

  // ==========================================================================
  // Array
  // ==========================================================================

  logic [MAC_HALVES-1:0] array_valid;

  bk_mac_array #(
      .LANES(LANES)
  ) u_array (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(take),
      .i_ctl  (ctl),
      .i_a    (i_a[grant]),
      .i_b    (i_b[grant]),
      .o_valid(array_valid),
      .o_tag  (o_tag),
      .o_lane (o_lane),
      .o_sum  (o_sum)
  );

  // ==========================================================================
  // Result routing
  // ==========================================================================

  logic [MAC_LAT-1:0] client_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_r <= '0;
    end else begin
      client_r <= {client_r[MAC_LAT-2:0], grant};
    end
  end

  always_comb begin
    o_valid = '0;
    o_valid[client_r[MAC_LAT-1]] = array_valid;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  // halves each client has opened and not closed
  logic [MAC_CLIENTS-1:0][MAC_HALVES-1:0] client_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      client_open_r <= '0;
    end else begin
      for (int c = 0; c < MAC_CLIENTS; c++) begin
        if (i_valid[c] && o_ready[c]) begin
          client_open_r[c] <= (client_open_r[c] | i_ctl[c].first) & ~i_ctl[c].last;
        end
      end
    end
  end

  a_no_interleave_0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid[0] && o_ready[0] |-> client_open_r[1] == '0);

  a_no_interleave_1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid[1] && o_ready[1] |-> client_open_r[0] == '0);

  a_one_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot(o_ready));

  a_reset_ready :
  assert property (@(posedge i_clk) !i_rst_n |-> o_ready == '0);

  a_owner_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    locked |-> o_ready[owner_r]);

  a_close_opened :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    take && locked |-> (ctl.last & ~ctl.first & ~open_r) == '0);
`endif
  // verilog_format: on

endmodule

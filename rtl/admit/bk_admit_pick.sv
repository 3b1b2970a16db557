// ============================================================================
// bk_admit_pick.sv : round-robin pick after the last winner
// ============================================================================

module bk_admit_pick #(
    parameter int N     = 16,
    parameter int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] i_req,
    input  logic [IDX_W-1:0] i_last,
    output logic             o_valid,
    output logic [IDX_W-1:0] o_idx
);

  localparam int NP = 2 ** IDX_W;

  logic [   NP-1:0] req_all;
  logic [   NP-1:0] req_above;
  logic [IDX_W-1:0] idx_all;
  logic [IDX_W-1:0] idx_above;
  logic             any_all;
  logic             any_above;

  // ==========================================================================
  // Requests above the last winner
  // ==========================================================================

  always_comb begin
    req_all   = '0;
    req_above = '0;
    for (int i = 0; i < N; i++) begin
      req_all[i]   = i_req[i];
      req_above[i] = i_req[i] && (IDX_W'(unsigned'(i)) > i_last);
    end
  end

  // ==========================================================================
  // Lowest set bit, log-depth tree
  // ==========================================================================

  function automatic logic [IDX_W:0] first_set(input logic [NP-1:0] bits);
    logic [NP-1:0]            valid;
    logic [NP-1:0][IDX_W-1:0] index;
    int                       width;
    valid = bits;
    for (int i = 0; i < NP; i++) begin
      index[i] = IDX_W'(unsigned'(i));
    end
    width = NP;
    for (int level = 0; level < IDX_W; level++) begin
      width = width / 2;
      for (int j = 0; j < NP / 2; j++) begin
        if (j < width) begin
          index[j] = valid[2*j] ? index[2*j] : index[2*j+1];
          valid[j] = valid[2*j] || valid[2*j+1];
        end
      end
    end
    return {valid[0], index[0]};
  endfunction

  assign {any_all, idx_all}     = first_set(req_all);
  assign {any_above, idx_above} = first_set(req_above);

  assign o_valid                = any_all;
  assign o_idx                  = any_above ? idx_above : idx_all;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // reference pick, the lowest requester above i_last or else the lowest
  logic             ref_valid;
  logic [IDX_W-1:0] ref_idx;

  always_comb begin
    ref_valid = 1'b0;
    ref_idx   = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (i_req[i]) begin
        ref_valid = 1'b1;
        ref_idx   = IDX_W'(unsigned'(i));
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (i_req[i] && (IDX_W'(unsigned'(i)) > i_last)) begin
        ref_idx = IDX_W'(unsigned'(i));
      end
    end
  end

  // The unit has no clock, so its checks are deferred immediate assertions
  // that see the settled inputs of every evaluation.
  always_comb begin
    a_valid_any : assert final (o_valid == ref_valid);

    a_pick_round_robin : assert final (!o_valid || o_idx == ref_idx);
  end
`endif

endmodule

// ============================================================================
// bk_ingress_cover.sv : ingress cover points
// ============================================================================

module bk_ingress_cover (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_trigger_event,
    input logic i_trigger_ref
);

  // event in the last cycle of a shot as the next starts
  c_trigger_cycle_event :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trigger_event);

  c_trigger_cycle_reference :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_trigger_ref);

endmodule

bind bk_ingress bk_ingress_cover u_cover (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_trigger_event(i_shot_start && (|i_tdc_valid)),
    .i_trigger_ref  (i_shot_start && i_ref_valid)
);

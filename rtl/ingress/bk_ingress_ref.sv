// ============================================================================
// bk_ingress_ref.sv : reference channel lane of the ingress
// ============================================================================

module bk_ingress_ref
  import bk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // reference TDC port
    input logic    i_tdc_valid,
    input tstamp_t i_tdc_time,

    // shot of the event in the input register
    input logic                i_live,
    input logic                i_zoom,
    input logic                i_bank,
    input logic                i_marker,
    input logic                i_enable,
    input logic [        13:0] i_ref_start,
    input logic [REF_ZS_W-1:0] i_ref_zs,

    // to the reference histogram
    output logic     o_ref_valid,
    output ref_upd_t o_ref_upd,

    output logic [1:0] o_pending,
    output logic       o_order_err,
    output logic       o_port_err
);

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic          in_valid_r;
  tstamp_t       in_time_r;
  logic    [1:0] gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_tdc_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_time_r <= i_tdc_time;
  end

  // ==========================================================================
  // Shot settings
  // ==========================================================================

  localparam int START_W = 15;
  localparam int DIST_W = 18;
  localparam logic [REF_BIN_W-1:0] ZOOM_BIN0 = REF_BIN_W'(REF_ZOOM_BASE);

  // A zoom shot moves the start by the window start Z, so the window is
  // found with the same subtraction as the coarse bins.
  logic               enable_r;
  logic [START_W-1:0] start_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
    end else if (i_marker) begin
      enable_r <= i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_marker) begin
      start_r <= START_W'(i_ref_start) + START_W'(i_ref_zs);
    end
  end

  // ==========================================================================
  // Checks and binning
  // ==========================================================================

  logic                    have_last_r;
  tstamp_t                 last_time_r;
  logic                    take;
  logic                    order_ok;
  logic                    accept;
  logic    [   DIST_W-1:0] start_dist;
  logic                    coarse_hit;
  logic                    zoom_hit;
  logic                    hit;
  logic    [REF_BIN_W-1:0] bin;

  assign take = in_valid_r && i_live && enable_r;
  assign order_ok = !have_last_r || (in_time_r > last_time_r);
  assign accept = take && order_ok;

  // coarse bins below 1024 LSB, zoom bins below 64 LSB from the start
  assign start_dist = DIST_W'(in_time_r) - DIST_W'(start_r);
  assign coarse_hit = (start_dist[DIST_W-1:10] == '0);
  assign zoom_hit = (start_dist[DIST_W-1:6] == '0);
  assign hit = accept && (i_zoom ? zoom_hit : coarse_hit);
  assign bin = i_zoom ? (ZOOM_BIN0 + REF_BIN_W'(start_dist[5:1])) : REF_BIN_W'(start_dist[9:4]);

  // a zoom bin is two LSB wide
  logic unused_half;
  assign unused_half = start_dist[0];

  // gap_r counts the cycles since the previous accepted event minus one,
  // saturating at 3, so an event seen with gap_r below 3 is too close
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gap_r <= 2'd3;
    end else if (accept) begin
      gap_r <= 2'd0;
    end else if (gap_r != 2'd3) begin
      gap_r <= gap_r + 2'd1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      have_last_r <= 1'b0;
    end else if (i_marker) begin
      have_last_r <= 1'b0;
    end else if (accept) begin
      have_last_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      last_time_r <= in_time_r;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic     ref_valid_r;
  ref_upd_t ref_upd_r;
  logic     order_err_r;
  logic     port_err_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ref_valid_r <= 1'b0;
      order_err_r <= 1'b0;
      port_err_r  <= 1'b0;
    end else begin
      ref_valid_r <= hit;
      order_err_r <= take && !order_ok;
      port_err_r  <= accept && (gap_r != 2'd3);
    end
  end

  always_ff @(posedge i_clk) begin
    ref_upd_r.bank <= i_bank;
    ref_upd_r.bin  <= bin;
  end

  assign o_ref_valid = ref_valid_r;
  assign o_ref_upd   = ref_upd_r;
  assign o_order_err = order_err_r;
  assign o_port_err  = port_err_r;

  always_comb begin
    o_pending = ({2{in_valid_r && i_live}} & {i_bank, !i_bank})
        | ({2{ref_valid_r}} & {ref_upd_r.bank, !ref_upd_r.bank});
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ref_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ref_valid |-> (o_ref_upd.bin < REF_BIN_W'(REF_BINS)));

  a_ref_zoom_bin :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |-> (i_zoom == (bin >= ZOOM_BIN0)));

  a_ref_in_shot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit |-> i_live && enable_r);
`endif

endmodule

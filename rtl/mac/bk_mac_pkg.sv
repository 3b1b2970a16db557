// ============================================================================
// bk_mac_pkg.sv : MAC array latency and result widths
// ============================================================================

package bk_mac_pkg;

  // verilog_format: off

  localparam int MAC_LAT     = 5;                      // beat taken to result
  localparam int MAC_SUM_W   = bk_pkg::MAC_ACC_W + 4;  // sum of 16 accumulators
  localparam int MAC_HALVES  = 2;
  localparam int MAC_CLIENTS = 2;

  // verilog_format: on

endpackage

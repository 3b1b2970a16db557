// ============================================================================
// bk_host_taps.sv : engine counters and bank-read tap for the host
// ============================================================================

module bk_host_taps
  import bk_pkg::*;
(
    // counters of the channel selected in each engine
    input  logic [NUM_ENG-1:0][CNT32_W-1:0] i_eng_offered,
    input  logic [NUM_ENG-1:0][CNT32_W-1:0] i_eng_accepted,
    input  logic [NUM_ENG-1:0][CNT32_W-1:0] i_eng_trunc,
    input  logic [NUM_ENG-1:0][CNT32_W-1:0] i_eng_notkept,
    output logic [CNT32_W-1:0]              o_offered,
    output logic [CNT32_W-1:0]              o_accepted,
    output logic [CNT32_W-1:0]              o_trunc,
    output logic [CNT32_W-1:0]              o_notkept,

    // bank reader to pile-up unit
    input  logic i_rd_valid,
    input  logic i_rd_ready,
    output logic o_tap_valid
);

  // counters of the unselected engine read as zero
  assign o_offered   = i_eng_offered[0] | i_eng_offered[1];
  assign o_accepted  = i_eng_accepted[0] | i_eng_accepted[1];
  assign o_trunc     = i_eng_trunc[0] | i_eng_trunc[1];
  assign o_notkept   = i_eng_notkept[0] | i_eng_notkept[1];

  // beats taken by the pile-up unit
  assign o_tap_valid = i_rd_valid & i_rd_ready;

endmodule

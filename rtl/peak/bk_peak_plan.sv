// ============================================================================
// bk_peak_plan.sv : zoom planner and plan store
// ============================================================================

module bk_peak_plan
  import bk_pkg::*;
  import bk_peak_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // echoes of a coarse job in increasing bin, held until o_done
    input logic                            i_start,
    input logic                            i_bank,
    input logic [  CH_W-1:0]               i_ch,
    input logic [  XR_W-1:0]               i_r_lim,
    input logic [ECHOES-1:0]               i_used,
    input logic [ECHOES-1:0][  RBIN_W-1:0] i_bin,
    input logic [ECHOES-1:0][  FPOS_W-1:0] i_f,
    input logic [ECHOES-1:0][OFFSET_W-1:0] i_u,

    output logic              o_done,
    output logic [ECHOES-1:0] o_zoomed,

    output zplan_t [1:0][NUM_CH-1:0] o_plan
);

  localparam int GROUPS = ECHOES;
  localparam int POS_W = ZPOS_W + 1;
  localparam int SUM_W = RBIN_W + 1;
  localparam int MID_W = POS_W + 2;
  localparam int USUM_W = OFFSET_W + 1;
  localparam logic [POS_W-1:0] POS_MAX = POS_W'(unsigned'(ZPOS_MAX));
  localparam logic [POS_W-1:0] WIN_SPAN = POS_W'(unsigned'(ZOOM_BINS));
  localparam logic [POS_W-1:0] CENTRE_BACK = POS_W'(12);
  localparam logic [POS_W-1:0] EDGE_SPAN = POS_W'(24);
  localparam logic [RBIN_W-1:0] GROUP_SPAN = RBIN_W'(2);
  localparam int OFFSET_SHIFT = 6;

  // ==========================================================================
  // Steps
  // ==========================================================================

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_GROUP  = 3'd1,
    ST_CHOOSE = 3'd2,
    ST_SPLIT1 = 3'd3,
    ST_SPLIT2 = 3'd4,
    ST_WRITE  = 3'd5
  } state_e;

  state_e state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE:   if (i_start) state_r <= ST_GROUP;
        ST_GROUP:  state_r <= ST_CHOOSE;
        ST_CHOOSE: state_r <= ST_SPLIT1;
        ST_SPLIT1: state_r <= ST_SPLIT2;
        ST_SPLIT2: state_r <= ST_WRITE;
        ST_WRITE:  state_r <= ST_IDLE;
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Echoes that may be zoomed
  // ==========================================================================

  logic [ECHOES-1:0]            eligible;
  logic [ECHOES-1:0][POS_W-1:0] centre;
  logic [ POS_W-1:0]            floor_pos;

  assign floor_pos = POS_W'(i_r_lim) << 3;

  always_comb begin
    for (int i = 0; i < ECHOES; i++) begin
      eligible[i] = i_used[i] && (i_bin[i] >= RBIN_W'(i_r_lim));
      centre[i]   = POS_W'(i_bin[i]) << 3;
    end
  end

  // ==========================================================================
  // Groups
  // ==========================================================================

  // A group takes every later echo within two bins of its first echo. The
  // echoes arrive sorted, so one pass in bin order finds them.
  logic [GROUPS-1:0]               group_valid_nxt;
  logic [GROUPS-1:0][  RBIN_W-1:0] group_first_nxt;
  logic [GROUPS-1:0][  RBIN_W-1:0] group_last_nxt;
  logic [GROUPS-1:0][  FPOS_W-1:0] group_f_nxt;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_u_first_nxt;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_u_last_nxt;
  logic [GROUPS-1:0]               group_valid_r;
  logic [GROUPS-1:0][  RBIN_W-1:0] group_first_r;
  logic [GROUPS-1:0][  RBIN_W-1:0] group_last_r;
  logic [GROUPS-1:0][  FPOS_W-1:0] group_f_r;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_u_first_r;
  logic [GROUPS-1:0][OFFSET_W-1:0] group_u_last_r;

  always_comb begin
    logic              open;
    logic [ SEL_W-1:0] current;
    logic [RBIN_W-1:0] head;

    group_valid_nxt   = '0;
    group_first_nxt   = '0;
    group_last_nxt    = '0;
    group_f_nxt       = '0;
    group_u_first_nxt = '0;
    group_u_last_nxt  = '0;
    open              = 1'b0;
    current           = '0;
    head              = '0;
    for (int i = 0; i < ECHOES; i++) begin
      if (eligible[i]) begin
        if (open && (i_bin[i] <= head + GROUP_SPAN)) begin
          group_last_nxt[current]   = i_bin[i];
          group_u_last_nxt[current] = i_u[i];
          if (i_f[i] > group_f_nxt[current]) begin
            group_f_nxt[current] = i_f[i];
          end
        end else begin
          if (open) begin
            current = current + 1'b1;
          end
          open                       = 1'b1;
          head                       = i_bin[i];
          group_valid_nxt[current]   = 1'b1;
          group_first_nxt[current]   = i_bin[i];
          group_last_nxt[current]    = i_bin[i];
          group_f_nxt[current]       = i_f[i];
          group_u_first_nxt[current] = i_u[i];
          group_u_last_nxt[current]  = i_u[i];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_GROUP) begin
      group_valid_r   <= group_valid_nxt;
      group_first_r   <= group_first_nxt;
      group_last_r    <= group_last_nxt;
      group_f_r       <= group_f_nxt;
      group_u_first_r <= group_u_first_nxt;
      group_u_last_r  <= group_u_last_nxt;
    end
  end

  // ==========================================================================
  // Three strongest groups and their wanted starts
  // ==========================================================================

  // With four groups the weakest one loses, the higher one of equal
  // strengths.
  logic [      GROUPS-1:0]            lose;
  logic [      GROUPS-1:0]            shift;
  logic [      GROUPS-1:0][POS_W-1:0] want;
  logic [ZOOM_WINDOWS-1:0]            exist_r;
  logic [ZOOM_WINDOWS-1:0][POS_W-1:0] start_r;

  always_comb begin
    for (int k = 0; k < GROUPS; k++) begin
      lose[k] = (group_valid_r == '1);
      for (int j = 0; j < GROUPS; j++) begin
        if ((j != k) && !((group_f_r[k] < group_f_r[j])
                          || ((group_f_r[k] == group_f_r[j]) && (k > j)))) begin
          lose[k] = 1'b0;
        end
      end
    end

    // windows behind the losing group move down one place
    for (int k = 0; k < GROUPS; k++) begin
      shift[k] = 1'b0;
      for (int j = 0; j <= k; j++) begin
        shift[k] = shift[k] || lose[j];
      end
    end

    // d = min(5600, max(8 R, 4 (ra + rb) - 12 + ((ua + ub) >>> 6)))
    for (int k = 0; k < GROUPS; k++) begin
      logic        [ SUM_W-1:0] span_sum;
      logic signed [USUM_W-1:0] offset_sum;
      logic signed [ MID_W-1:0] middle;
      span_sum = SUM_W'(group_first_r[k]) + SUM_W'(group_last_r[k]);
      offset_sum = USUM_W'(signed'(group_u_first_r[k])) + USUM_W'(signed'(group_u_last_r[k]));
      middle     = signed'(MID_W'({span_sum, 2'b00})) - signed'(MID_W'(CENTRE_BACK))
          + MID_W'(offset_sum >>> OFFSET_SHIFT);
      if (middle < signed'(MID_W'(floor_pos))) begin
        want[k] = floor_pos;
      end else if (middle > signed'(MID_W'(POS_MAX))) begin
        want[k] = POS_MAX;
      end else begin
        want[k] = middle[POS_W-1:0];
      end
    end
  end

  // ==========================================================================
  // Split of overlapping windows
  // ==========================================================================

  // Window j moves its predecessor down to the midpoint of their centres,
  // but never below the window before that (or 8 R for the first).
  logic             split_need;
  logic [POS_W-1:0] split_mid;
  logic [POS_W-1:0] split_low;
  logic [POS_W-1:0] split_prev;
  logic [POS_W-1:0] split_prev_start;
  logic [POS_W-1:0] split_want;

  always_comb begin
    if (state_r == ST_SPLIT1) begin
      split_prev_start = start_r[0];
      split_want       = start_r[1];
      split_low        = floor_pos;
    end else begin
      split_prev_start = start_r[1];
      split_want       = start_r[2];
      split_low        = start_r[0] + WIN_SPAN;
    end
    split_need = (split_want < (split_prev_start + WIN_SPAN));
    split_mid  = POS_W'(((POS_W + 1)'(split_prev_start) + (POS_W + 1)'(split_want)
        + (POS_W + 1)'(WIN_SPAN)) >> 1);
    if (split_mid >= (split_low + WIN_SPAN)) begin
      split_prev = split_mid - WIN_SPAN;
    end else begin
      split_prev = split_low;
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      ST_CHOOSE: begin
        for (int w = 0; w < ZOOM_WINDOWS; w++) begin
          exist_r[w] <= shift[w] ? group_valid_r[w+1] : group_valid_r[w];
          start_r[w] <= shift[w] ? want[w+1] : want[w];
        end
      end
      ST_SPLIT1: begin
        if (exist_r[1] && split_need) begin
          start_r[0] <= split_prev;
          start_r[1] <= split_prev + WIN_SPAN;
        end
      end
      ST_SPLIT2: begin
        if (exist_r[2] && split_need) begin
          start_r[1] <= split_prev;
          start_r[2] <= split_prev + WIN_SPAN;
        end
      end
      default: begin
      end
    endcase
  end

  // ==========================================================================
  // Plan store and zoomed echoes
  // ==========================================================================

  // Unused windows hold start 0. An echo is zoomed when its bin centre lies
  // more than 1 ns inside a window, s < 8 r < s + 24.
  zplan_t                          plan_nxt;
  logic   [ECHOES-1:0]             zoomed_nxt;
  zplan_t [       1:0][NUM_CH-1:0] plan_r;
  logic   [ECHOES-1:0]             zoomed_r;
  logic                            done_r;

  always_comb begin
    for (int w = 0; w < ZOOM_WINDOWS; w++) begin
      plan_nxt[w].valid = exist_r[w] && (start_r[w] <= POS_MAX);
      plan_nxt[w].start = plan_nxt[w].valid ? start_r[w][ZPOS_W-1:0] : '0;
    end
    for (int i = 0; i < ECHOES; i++) begin
      zoomed_nxt[i] = 1'b0;
      for (int w = 0; w < ZOOM_WINDOWS; w++) begin
        if (eligible[i] && plan_nxt[w].valid && (centre[i] > start_r[w])
            && (centre[i] < (start_r[w] + EDGE_SPAN))) begin
          zoomed_nxt[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_r <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= (state_r == ST_WRITE);
      if (state_r == ST_WRITE) begin
        plan_r[i_bank][i_ch] <= plan_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_WRITE) begin
      zoomed_r <= zoomed_nxt;
    end
  end

  assign o_done   = done_r;
  assign o_zoomed = zoomed_r;
  assign o_plan   = plan_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ST_IDLE));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_WRITE) |-> (int'(i_ch) < NUM_CH));

  a_one_loser :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_CHOOSE) |-> $onehot0(
      lose
  ));

  a_inputs_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((state_r != ST_IDLE) && (state_r != ST_WRITE))
        |=> $stable(
      {i_bank, i_ch, i_r_lim, i_used, i_bin, i_f, i_u}
  ));

  // valid windows first, ordered and disjoint, in every plan
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
      for (genvar w = 0; w + 1 < ZOOM_WINDOWS; w++) begin : g_win
        a_plan_ordered :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            plan_r[b][c][w+1].valid |->
              (plan_r[b][c][w].valid
               && (POS_W'(plan_r[b][c][w+1].start) >= (POS_W'(plan_r[b][c][w].start) + WIN_SPAN))));
      end
      for (genvar w = 0; w < ZOOM_WINDOWS; w++) begin : g_range
        a_plan_start :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            plan_r[b][c][w].valid |-> (plan_r[b][c][w].start <= ZPOS_W'(ZPOS_MAX)));
      end
    end
  end
`endif

endmodule

// ============================================================================
// bk_host_regs.sv : register file, shadow set, contexts and interrupts
// ============================================================================

module bk_host_regs
  import bk_pkg::*;
#(
    parameter int NUM_CH = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    // register bus
    input  logic                  i_reg_req,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [          31:0] i_reg_wdata,
    input  logic [           3:0] i_reg_strb,
    output logic [          31:0] o_reg_rdata,
    output logic                  o_reg_err,

    output logic o_irq,

    // contexts
    output ctx_t [NUM_CTX-1:0] o_ctx,
    output logic [  CTX_W-1:0] o_ctx_cur,
    input  logic               i_col_boundary,
    input  logic [NUM_CTX-1:0] i_ctx_busy,

    // sequencer commands and status
    output logic                     o_enable,
    output logic                     o_stop,
    output logic                     o_abort,
    output logic                     o_dither_en,
    output logic       [       15:0] o_dither_seed,
    input  seq_state_e               i_seq_state,
    input  logic       [        1:0] i_bank_clear,
    input  logic       [CNT32_W-1:0] i_idle_cycles,
    input  logic                     i_overrun,
    input  logic                     i_stopped,
    input  logic                     i_port_err,

    // record buffer events
    input logic i_col_ready,
    input logic i_col_drop,
    input logic i_col_done,

    // per-channel counters
    output logic [        5:0] o_cnt_sel,
    output logic               o_cnt_clear,
    input  logic [CNT32_W-1:0] i_cnt_offered,
    input  logic [CNT32_W-1:0] i_cnt_accepted,
    input  logic [CNT32_W-1:0] i_cnt_trunc,
    input  logic [CNT32_W-1:0] i_cnt_notkept,
    input  logic [CNT32_W-1:0] i_cnt_order,
    input  logic [CNT32_W-1:0] i_cnt_port
);

  // ==========================================================================
  // Field masks and reset values
  // ==========================================================================

  localparam logic [31:0] MASK_SHOTS = 32'h0FFF_0FFF;
  localparam logic [31:0] MASK_COLUMNS = 32'h0000_007F;
  localparam logic [31:0] MASK_ADMIT = 32'h0000_0F07;
  localparam logic [31:0] MASK_TIMING = 32'h03FF_03FF;
  localparam logic [31:0] MASK_REF = 32'h8FFF_3FFF;
  localparam logic [31:0] MASK_AMBIENT = 32'h0FFF_3F07;
  localparam logic [31:0] MASK_PEAK = 32'h0000_0FFF;
  localparam logic [31:0] MASK_SKEW = 32'h0000_03FF;
  localparam logic [31:0] MASK_GATE = 32'h03FF_03FF;
  localparam logic [31:0] MASK_DITHER = 32'hFFFF_0001;
  localparam logic [31:0] MASK_IRQ = 32'h0000_003F;
  localparam logic [31:0] MASK_CNT_SEL = 32'h0000_003F;

  localparam logic [31:0] RST_SHOTS = 32'h0080_0080;
  localparam logic [31:0] RST_COLUMNS = 32'h0000_0001;
  localparam logic [31:0] RST_ADMIT = 32'h0000_0104;
  localparam logic [31:0] RST_TIMING = 32'h0200_0200;
  localparam logic [31:0] RST_REF = 32'h8004_0300;
  localparam logic [31:0] RST_AMBIENT = 32'h0008_0006;
  localparam logic [31:0] RST_PEAK = 32'h0000_0250;
  localparam logic [31:0] RST_CHAN_EN = 32'hFFFF_FFFF;
  localparam logic [31:0] RST_SKEW = 32'h0000_0000;
  localparam logic [31:0] RST_GATE = 32'h02BF_0000;
  localparam logic [31:0] RST_DITHER = 32'h0001_0000;

  localparam int LAST_RANGE_BIN = RANGE_BINS - 1;
  localparam logic [9:0] LAST_BIN = LAST_RANGE_BIN[9:0];
  localparam logic [6:0] COLUMNS_MAX = COLS_MAX[6:0];
  localparam logic [G_W-1:0] G_LIMIT = G_MAX[G_W-1:0];
  localparam logic [DEAD_W-1:0] DEAD_LIMIT = DEAD_MAX[DEAD_W-1:0];
  localparam logic [5:0] CHAN_LIMIT = NUM_CH[5:0];
  localparam logic [NUM_CH_MAX-1:0][31:0] RST_GATES = '{default: RST_GATE};

  // ==========================================================================
  // Helpers
  // ==========================================================================

  function automatic logic [31:0] merge_strobes(input logic [31:0] old_value,
                                                input logic [31:0] new_value,
                                                input logic [3:0] strobes, input logic [31:0] mask);
    logic [31:0] lanes;
    for (int b = 0; b < 4; b++) begin
      lanes[8*b+:8] = {8{strobes[b]}};
    end
    return ((old_value & ~lanes) | (new_value & lanes)) & mask;
  endfunction

  function automatic logic [31:0] sat_inc(input logic [31:0] value);
    return (&value) ? value : value + 32'd1;
  endfunction

  function automatic logic [9:0] clamp_bin(input logic [9:0] bin);
    return (bin > LAST_BIN) ? LAST_BIN : bin;
  endfunction

  // Clamp the stored register words into a context. The stored words keep
  // the values as written, so only the copy into a slot is clamped. Only the
  // field bits of each word are read.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ctx_t make_ctx(
      input logic [31:0] shots, input logic [31:0] columns, input logic [31:0] admit,
      input logic [31:0] timing, input logic [31:0] ref_word, input logic [31:0] ambient,
      input logic [31:0] peak, input logic [31:0] chan_en, input logic [NUM_CH_MAX-1:0][9:0] skew,
      input logic [NUM_CH_MAX-1:0][31:0] gate);
    ctx_t       ctx;
    logic [2:0] pre_len;
    logic [6:0] guard_max;

    for (int c = 0; c < NUM_CH_MAX; c++) begin
      ctx.chan[c].skew       = skew[c];
      ctx.chan[c].gate_start = clamp_bin(gate[c][9:0]);
      ctx.chan[c].gate_end   = clamp_bin(gate[c][25:16]);
      ctx.chan[c].enable     = chan_en[c];
    end

    ctx.shots_coarse = (shots[11:0] == '0) ? 12'd1 : shots[11:0];
    ctx.shots_zoom   = (shots[27:16] == '0) ? 12'd1 : shots[27:16];

    if (columns[6:0] == '0) begin
      ctx.columns = 7'd1;
    end else if (columns[6:0] > COLUMNS_MAX) begin
      ctx.columns = COLUMNS_MAX;
    end else begin
      ctx.columns = columns[6:0];
    end

    ctx.g            = (admit[2:0] > G_LIMIT) ? G_LIMIT : admit[2:0];
    ctx.quantum      = (admit[11:8] == '0) ? 4'd1 : admit[11:8];

    ctx.dead_time    = (timing[25:16] > DEAD_LIMIT) ? DEAD_LIMIT : timing[25:16];

    // The span must not start inside the dead time of the previous shot's
    // last event, which the lanes do not carry across the trigger.
    ctx.hist_start   = (timing[9:0] < ctx.dead_time) ? ctx.dead_time : timing[9:0];

    ctx.ref_start    = ref_word[13:0];
    ctx.ref_min      = ref_word[27:16];
    ctx.ref_enable   = ref_word[31];

    pre_len          = (ambient[2:0] > 3'd6) ? 3'd6 : ambient[2:0];
    guard_max        = 7'd64 - (7'd1 << pre_len);
    ctx.pre_len_log2 = pre_len;
    ctx.guard        = ({1'b0, ambient[13:8]} > guard_max) ? guard_max[5:0] : ambient[13:8];
    ctx.live_floor   = ambient[27:16];

    ctx.k            = peak[7:0];
    ctx.radius       = (peak[11:8] == '0) ? 4'd1 : peak[11:8];
    return ctx;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // shadow set, as written
  logic [          31:0]       shots_r;
  logic [          31:0]       columns_r;
  logic [          31:0]       admit_r;
  logic [          31:0]       timing_r;
  logic [          31:0]       ref_r;
  logic [          31:0]       ambient_r;
  logic [          31:0]       peak_r;
  logic [          31:0]       chan_en_r;
  logic [    NUM_CH-1:0][ 9:0] skew_r;
  logic [    NUM_CH-1:0][31:0] gate_r;

  // live registers
  logic                        commit_pend_r;
  logic [     IRQ_W-1:0]       irq_raw_r;
  logic [     IRQ_W-1:0]       irq_en_r;
  logic [          31:0]       dither_r;
  logic [           5:0]       cnt_sel_r;
  logic [   CNT32_W-1:0]       overruns_r;
  logic [   CNT32_W-1:0]       col_drops_r;
  logic [   CNT32_W-1:0]       col_done_r;
  logic                        enable_r;
  logic                        stop_r;
  logic                        abort_r;
  logic                        cnt_clear_r;

  // contexts
  ctx_t [   NUM_CTX-1:0]       ctx_r;
  logic [     CTX_W-1:0]       ctx_cur_r;

  // decode
  logic                        wr;
  logic                        wr_ok;
  logic                        mapped;
  logic                        is_chan;
  logic [           5:0]       chan_index;
  logic                        chan_gate;
  logic [          31:0]       chan_rdata;

  // commit
  ctx_t                        shadow_ctx;
  logic [NUM_CH_MAX-1:0][ 9:0] skew_full;
  logic [NUM_CH_MAX-1:0][31:0] gate_full;
  logic [   NUM_CTX-1:0]       slot_free;
  logic [   NUM_CTX-1:0]       ctx_in_use;
  logic [     CTX_W-1:0]       free_index;
  logic                        commit_go;
  logic                        commit_set;
  logic [     IRQ_W-1:0]       irq_event;
  logic [     IRQ_W-1:0]       irq_clear;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  assign wr         = i_reg_req & i_reg_write;
  assign is_chan    = (i_reg_addr[11:9] == 3'b001) & (i_reg_addr[1:0] == 2'b00);
  assign chan_index = i_reg_addr[8:3];
  assign chan_gate  = i_reg_addr[2];

  always_comb begin
    mapped = 1'b1;
    case (i_reg_addr)
      REG_ID, REG_CTRL, REG_STATUS, REG_IRQ_RAW, REG_IRQ_EN, REG_IRQ_STATUS, REG_DITHER,
      REG_LASER_IDLE, REG_OVERRUNS, REG_COL_DROPS, REG_COL_DONE, REG_CNT_SEL,
      REG_CNT_OFFERED, REG_CNT_ACCEPT, REG_CNT_TRUNC, REG_CNT_NOTKEPT, REG_CNT_ORDER,
      REG_CNT_PORT, REG_CNT_CLEAR, REG_SHOTS, REG_COLUMNS, REG_ADMIT, REG_TIMING, REG_REF,
      REG_AMBIENT, REG_PEAK, REG_CHAN_EN:
      mapped = 1'b1;
      default: mapped = is_chan && (chan_index < CHAN_LIMIT);
    endcase
  end

  assign o_reg_err = i_reg_req & ~mapped;
  assign wr_ok     = wr & mapped;

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    chan_rdata = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (chan_index == c[5:0]) begin
        chan_rdata = chan_gate ? gate_r[c] : {22'd0, skew_r[c]};
      end
    end
  end

  always_comb begin
    o_reg_rdata = '0;
    case (i_reg_addr)
      REG_ID:          o_reg_rdata = ID_VALUE;
      REG_CTRL:        o_reg_rdata[CTRL_COMMIT] = commit_pend_r;
      REG_STATUS: begin
        o_reg_rdata[2:0]   = i_seq_state;
        o_reg_rdata[5:4]   = i_bank_clear;
        o_reg_rdata[11:8]  = ctx_in_use;
        o_reg_rdata[13:12] = ctx_cur_r;
        o_reg_rdata[16]    = (i_seq_state != SEQ_INIT);
      end
      REG_IRQ_RAW:     o_reg_rdata[IRQ_W-1:0] = irq_raw_r;
      REG_IRQ_EN:      o_reg_rdata[IRQ_W-1:0] = irq_en_r;
      REG_IRQ_STATUS:  o_reg_rdata[IRQ_W-1:0] = irq_raw_r & irq_en_r;
      REG_DITHER:      o_reg_rdata = dither_r;
      REG_LASER_IDLE:  o_reg_rdata = i_idle_cycles;
      REG_OVERRUNS:    o_reg_rdata = overruns_r;
      REG_COL_DROPS:   o_reg_rdata = col_drops_r;
      REG_COL_DONE:    o_reg_rdata = col_done_r;
      REG_CNT_SEL:     o_reg_rdata[5:0] = cnt_sel_r;
      REG_CNT_OFFERED: o_reg_rdata = i_cnt_offered;
      REG_CNT_ACCEPT:  o_reg_rdata = i_cnt_accepted;
      REG_CNT_TRUNC:   o_reg_rdata = i_cnt_trunc;
      REG_CNT_NOTKEPT: o_reg_rdata = i_cnt_notkept;
      REG_CNT_ORDER:   o_reg_rdata = i_cnt_order;
      REG_CNT_PORT:    o_reg_rdata = i_cnt_port;
      REG_SHOTS:       o_reg_rdata = shots_r;
      REG_COLUMNS:     o_reg_rdata = columns_r;
      REG_ADMIT:       o_reg_rdata = admit_r;
      REG_TIMING:      o_reg_rdata = timing_r;
      REG_REF:         o_reg_rdata = ref_r;
      REG_AMBIENT:     o_reg_rdata = ambient_r;
      REG_PEAK:        o_reg_rdata = peak_r;
      REG_CHAN_EN:     o_reg_rdata = chan_en_r;
      default:         o_reg_rdata = (is_chan && mapped) ? chan_rdata : 32'd0;
    endcase
  end

  // ==========================================================================
  // Shadow set
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shots_r   <= RST_SHOTS;
      columns_r <= RST_COLUMNS;
      admit_r   <= RST_ADMIT;
      timing_r  <= RST_TIMING;
      ref_r     <= RST_REF;
      ambient_r <= RST_AMBIENT;
      peak_r    <= RST_PEAK;
      chan_en_r <= RST_CHAN_EN;
      for (int c = 0; c < NUM_CH; c++) begin
        skew_r[c] <= RST_SKEW[9:0];
        gate_r[c] <= RST_GATE;
      end
    end else if (wr_ok) begin
      case (i_reg_addr)
        REG_SHOTS:   shots_r <= merge_strobes(shots_r, i_reg_wdata, i_reg_strb, MASK_SHOTS);
        REG_COLUMNS: columns_r <= merge_strobes(columns_r, i_reg_wdata, i_reg_strb, MASK_COLUMNS);
        REG_ADMIT:   admit_r <= merge_strobes(admit_r, i_reg_wdata, i_reg_strb, MASK_ADMIT);
        REG_TIMING:  timing_r <= merge_strobes(timing_r, i_reg_wdata, i_reg_strb, MASK_TIMING);
        REG_REF:     ref_r <= merge_strobes(ref_r, i_reg_wdata, i_reg_strb, MASK_REF);
        REG_AMBIENT: ambient_r <= merge_strobes(ambient_r, i_reg_wdata, i_reg_strb, MASK_AMBIENT);
        REG_PEAK:    peak_r <= merge_strobes(peak_r, i_reg_wdata, i_reg_strb, MASK_PEAK);
        REG_CHAN_EN: chan_en_r <= merge_strobes(chan_en_r, i_reg_wdata, i_reg_strb, '1);
        default: begin
          for (int c = 0; c < NUM_CH; c++) begin
            if (is_chan && chan_index == c[5:0]) begin
              if (chan_gate) begin
                gate_r[c] <= merge_strobes(gate_r[c], i_reg_wdata, i_reg_strb, MASK_GATE);
              end else begin
                skew_r[c] <=
                    10'(merge_strobes({22'd0, skew_r[c]}, i_reg_wdata, i_reg_strb, MASK_SKEW));
              end
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Live registers
  // ==========================================================================

  assign irq_clear = (wr_ok && i_reg_addr == REG_IRQ_RAW && i_reg_strb[0]) ?
                     i_reg_wdata[IRQ_W-1:0] : '0;

  assign commit_set = wr_ok && (i_reg_addr == REG_CTRL) && i_reg_strb[0] &&
                      i_reg_wdata[CTRL_COMMIT];

  always_comb begin
    irq_event                = '0;
    irq_event[IRQ_COL_READY] = i_col_ready;
    irq_event[IRQ_COL_DROP]  = i_col_drop;
    irq_event[IRQ_OVERRUN]   = i_overrun;
    irq_event[IRQ_STOPPED]   = i_stopped;
    irq_event[IRQ_PORT_ERR]  = i_port_err;
    irq_event[IRQ_COMMIT]    = commit_go;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_raw_r   <= '0;
      irq_en_r    <= '0;
      dither_r    <= RST_DITHER;
      cnt_sel_r   <= '0;
      overruns_r  <= '0;
      col_drops_r <= '0;
      col_done_r  <= '0;
      enable_r    <= 1'b0;
      stop_r      <= 1'b0;
      abort_r     <= 1'b0;
      cnt_clear_r <= 1'b0;
    end else begin
      // an event in the clear cycle keeps its bit set
      irq_raw_r <= (irq_raw_r & ~irq_clear) | irq_event;

      if (wr_ok && i_reg_addr == REG_IRQ_EN) begin
        irq_en_r <= IRQ_W'(merge_strobes(32'(irq_en_r), i_reg_wdata, i_reg_strb, MASK_IRQ));
      end
      if (wr_ok && i_reg_addr == REG_DITHER) begin
        dither_r <= merge_strobes(dither_r, i_reg_wdata, i_reg_strb, MASK_DITHER);
      end
      if (wr_ok && i_reg_addr == REG_CNT_SEL) begin
        cnt_sel_r <= 6'(merge_strobes(32'(cnt_sel_r), i_reg_wdata, i_reg_strb, MASK_CNT_SEL));
      end

      if (i_overrun) begin
        overruns_r <= sat_inc(overruns_r);
      end
      if (i_col_drop) begin
        col_drops_r <= sat_inc(col_drops_r);
      end
      if (i_col_done) begin
        col_done_r <= sat_inc(col_done_r);
      end

      // command pulses, one cycle after the access phase
      enable_r    <= wr_ok && i_reg_addr == REG_CTRL && i_reg_strb[0] && i_reg_wdata[CTRL_ENABLE];
      stop_r      <= wr_ok && i_reg_addr == REG_CTRL && i_reg_strb[0] && i_reg_wdata[CTRL_STOP];
      abort_r     <= wr_ok && i_reg_addr == REG_CTRL && i_reg_strb[0] && i_reg_wdata[CTRL_ABORT];
      cnt_clear_r <= wr_ok && i_reg_addr == REG_CNT_CLEAR && i_reg_strb[0] && i_reg_wdata[0];
    end
  end

  // ==========================================================================
  // Contexts and commit
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < NUM_CH_MAX; c++) begin
      if (c < NUM_CH) begin
        skew_full[c] = skew_r[c];
        gate_full[c] = gate_r[c];
      end else begin
        skew_full[c] = RST_SKEW[9:0];
        gate_full[c] = RST_GATE;
      end
    end
  end

  assign shadow_ctx = make_ctx(
      shots_r,
      columns_r,
      admit_r,
      timing_r,
      ref_r,
      ambient_r,
      peak_r,
      chan_en_r,
      skew_full,
      gate_full
  );

  always_comb begin
    ctx_in_use = i_ctx_busy;
    ctx_in_use[ctx_cur_r] = 1'b1;
  end

  assign slot_free = ~ctx_in_use;

  always_comb begin
    free_index = '0;
    for (int s = NUM_CTX - 1; s >= 0; s--) begin
      if (slot_free[s]) begin
        free_index = s[CTX_W-1:0];
      end
    end
  end

  // A commit written in the strobe cycle is pending only from the next cycle,
  // and the copy reads the shadow words before any write of this cycle.
  assign commit_go = commit_pend_r && (|slot_free) && (i_col_boundary || i_seq_state == SEQ_IDLE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_pend_r <= 1'b0;
      ctx_cur_r     <= '0;
      for (int s = 0; s < NUM_CTX; s++) begin
        ctx_r[s] <= make_ctx(
            RST_SHOTS,
            RST_COLUMNS,
            RST_ADMIT,
            RST_TIMING,
            RST_REF,
            RST_AMBIENT,
            RST_PEAK,
            RST_CHAN_EN,
            '0,
            RST_GATES
        );
      end
    end else begin
      if (commit_set) begin
        commit_pend_r <= 1'b1;
      end else if (commit_go) begin
        commit_pend_r <= 1'b0;
      end

      if (commit_go) begin
        ctx_r[free_index] <= shadow_ctx;
        ctx_cur_r         <= free_index;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_ctx         = ctx_r;
  assign o_ctx_cur     = ctx_cur_r;
  assign o_irq         = |(irq_raw_r & irq_en_r);
  assign o_enable      = enable_r;
  assign o_stop        = stop_r;
  assign o_abort       = abort_r;
  assign o_dither_en   = dither_r[0];
  assign o_dither_seed = (dither_r[31:16] == '0) ? 16'd1 : dither_r[31:16];
  assign o_cnt_sel     = cnt_sel_r;
  assign o_cnt_clear   = cnt_clear_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  a_commit_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_go |-> !i_ctx_busy[free_index] && free_index != ctx_cur_r);

  // a slot in use by a column never changes
  for (genvar s = 0; s < NUM_CTX; s++) begin : g_ctx_stable
    a_busy_slot_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctx_busy[s] |=> $stable(ctx_r[s]));
  end

  a_current_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(ctx_cur_r));

  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_reg_req));

  a_bus_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req |-> !$isunknown({i_reg_write, i_reg_addr}));
`endif
// verilog_format: on

endmodule

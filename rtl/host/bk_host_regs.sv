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
    output ctx_t      [NUM_CTX-1:0]             o_ctx,
    output chan_cfg_t [NUM_CTX-1:0][NUM_CH-1:0] o_chan_ctx,
    output logic      [  CTX_W-1:0]             o_ctx_cur,
    input  logic                                i_col_boundary,
    input  logic      [NUM_CTX-1:0]             i_ctx_busy,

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
    input logic i_rec_err,

    // columns the sequencer ends without a record
    input logic       i_lost_valid,
    input logic [1:0] i_lost_count,

    // crosstalk canceller
    output logic                    o_cal,
    output logic        [CAL_W-1:0] o_cal_cols,
    input  logic                    i_cal_pending,
    input  logic                    i_calibrated,
    input  logic                    i_cal_busy,
    input  logic                    i_cal_done,
    output logic                    o_wsel_write,
    output logic        [ CH_W-1:0] o_wsel_ch,
    output logic        [      3:0] o_wsel_tap,
    input  logic signed [  W_W-1:0] i_wdata,
    input  logic                    i_wdata_valid,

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
  localparam logic [31:0] MASK_PEAK = 32'h0000_FFFF;
  localparam logic [31:0] MASK_SKEW = 32'hFFFF_03FF;
  localparam logic [31:0] MASK_GATE = 32'h03FF_03FF;
  localparam logic [31:0] MASK_DITHER = 32'hFFFF_0001;
  localparam logic [31:0] MASK_IRQ = 32'h0000_01FF;
  localparam logic [31:0] MASK_CNT_SEL = 32'h0000_003F;
  localparam logic [31:0] MASK_XT_CTRL = 32'hFF0F_013F;
  localparam logic [31:0] MASK_XT_ALIGN = 32'h0000_003F;
  localparam logic [31:0] MASK_XT_CAL = 32'h0000_00FF;
  localparam logic [31:0] MASK_XT_WSEL = 32'h0000_0F1F;

  localparam logic [31:0] RST_SHOTS = 32'h0080_0080;
  localparam logic [31:0] RST_COLUMNS = 32'h0000_0001;
  localparam logic [31:0] RST_ADMIT = 32'h0000_0104;
  localparam logic [31:0] RST_TIMING = 32'h0200_0200;
  localparam logic [31:0] RST_REF = 32'h8004_0300;
  localparam logic [31:0] RST_AMBIENT = 32'h0008_0006;
  localparam logic [31:0] RST_PEAK = 32'h0000_4250;
  localparam logic [31:0] RST_CHAN_EN = 32'hFFFF_FFFF;
  localparam logic [31:0] RST_SKEW = 32'h0000_0000;
  localparam logic [31:0] RST_GATE = 32'h02BF_0000;
  localparam logic [31:0] RST_DITHER = 32'h0001_0000;
  localparam logic [31:0] RST_XT_CTRL = 32'h0804_0120;
  localparam logic [31:0] RST_XT_STEP = 32'h0100_2000;
  localparam logic [31:0] RST_XT_ALIGN = 32'h0000_0020;
  localparam logic [31:0] RST_XT_CAL = 32'h0000_0010;

  // two taps per template word, tap 2n in the low half
  localparam int TMPL_WORDS = TAPS / 2;
  localparam logic [TMPL_WORDS-1:0][31:0] RST_TMPL_COARSE = '{
      3: 32'h4000_2000,
      4: 32'h0000_2000,
      default: 32'h0000_0000
  };
  localparam logic [TMPL_WORDS-1:0][31:0] RST_TMPL_ZOOM = '{
      2: 32'h2000_0000,
      3: 32'h4000_4000,
      4: 32'h2000_4000,
      default: 32'h0000_0000
  };

  // two walk entries per word, entry 2n in the low half
  localparam int WALK_WORDS = WALK_ENTRIES / 2;
  localparam logic [WALK_WORDS-1:0][31:0] RST_WALK = '0;

  localparam int LAST_RANGE_BIN = RANGE_BINS - 1;
  localparam logic [9:0] LAST_BIN = LAST_RANGE_BIN[9:0];
  localparam logic [6:0] COLUMNS_MAX = COLS_MAX[6:0];
  localparam logic [G_W-1:0] G_LIMIT = G_MAX[G_W-1:0];
  localparam logic [DEAD_W-1:0] DEAD_LIMIT = DEAD_MAX[DEAD_W-1:0];
  localparam logic [5:0] CHAN_LIMIT = NUM_CH[5:0];
  localparam logic [XT_R_W-1:0] XT_RANGE_LIMIT = XT_R_MAX[XT_R_W-1:0];
  localparam logic [MU_W-1:0] XT_MU_LIMIT = 16'hFFF0;
  localparam logic [6:0] TMPL_COARSE_PAGE = REG_TMPL_COARSE[11:5];
  localparam logic [6:0] TMPL_ZOOM_PAGE = REG_TMPL_ZOOM[11:5];
  localparam logic [6:0] WALK_PAGE = REG_WALK[11:5];
  localparam int PASS_MIN_SHOTS = pass_min(NUM_CH);
  localparam logic [SHOTS_W-1:0] PASS_MIN = PASS_MIN_SHOTS[SHOTS_W-1:0];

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
      input logic [31:0] peak, input logic [31:0] xt_ctrl, input logic [31:0] xt_step,
      input logic [31:0] xt_align, input logic [TMPL_WORDS-1:0][31:0] tmpl_coarse,
      input logic [TMPL_WORDS-1:0][31:0] tmpl_zoom, input logic [WALK_WORDS-1:0][31:0] walk);
    ctx_t       ctx;
    logic [2:0] pre_len;
    logic [6:0] guard_max;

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
    ctx.zradius      = (peak[15:12] == '0) ? 4'd1 : peak[15:12];

    for (int n = 0; n < TMPL_WORDS; n++) begin
      ctx.tmpl_coarse[2*n]   = tmpl_coarse[n][15:0];
      ctx.tmpl_coarse[2*n+1] = tmpl_coarse[n][31:16];
      ctx.tmpl_zoom[2*n]     = tmpl_zoom[n][15:0];
      ctx.tmpl_zoom[2*n+1]   = tmpl_zoom[n][31:16];
    end

    for (int n = 0; n < WALK_WORDS; n++) begin
      ctx.walk[2*n]   = walk[n][15:0];
      ctx.walk[2*n+1] = walk[n][31:16];
    end

    ctx.xt_range   = (xt_ctrl[5:0] > XT_RANGE_LIMIT) ? XT_RANGE_LIMIT : xt_ctrl[5:0];
    ctx.xt_adapt   = xt_ctrl[8];
    ctx.xt_hold    = xt_ctrl[19:16];
    ctx.xt_dt_gain = xt_ctrl[31:24];
    ctx.xt_eps     = (xt_step[31:16] == '0) ? 16'd1 : xt_step[31:16];
    ctx.xt_align   = xt_align[5:0];

    if (xt_step[15:0] == '0) begin
      ctx.xt_mu = 16'd1;
    end else if (xt_step[15:0] > XT_MU_LIMIT) begin
      ctx.xt_mu = XT_MU_LIMIT;
    end else begin
      ctx.xt_mu = xt_step[15:0];
    end

    return ctx;
  endfunction

  function automatic chan_cfg_t make_chan(input logic [31:0] skew, input logic [31:0] gate,
                                          input logic enable);
    chan_cfg_t cfg;
    cfg.offset     = skew[31:16];
    cfg.skew       = skew[9:0];
    cfg.gate_start = clamp_bin(gate[9:0]);
    cfg.gate_end   = clamp_bin(gate[25:16]);
    cfg.enable     = enable;
    return cfg;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // shadow set, as written
  logic      [          31:0]             shots_r;
  logic      [          31:0]             columns_r;
  logic      [          31:0]             admit_r;
  logic      [          31:0]             timing_r;
  logic      [          31:0]             ref_r;
  logic      [          31:0]             ambient_r;
  logic      [          31:0]             peak_r;
  logic      [          31:0]             chan_en_r;
  logic      [          31:0]             xt_ctrl_r;
  logic      [          31:0]             xt_step_r;
  logic      [          31:0]             xt_align_r;
  logic      [TMPL_WORDS-1:0][      31:0] tmpl_coarse_r;
  logic      [TMPL_WORDS-1:0][      31:0] tmpl_zoom_r;
  logic      [WALK_WORDS-1:0][      31:0] walk_r;
  logic      [    NUM_CH-1:0][      31:0] skew_r;
  logic      [    NUM_CH-1:0][      31:0] gate_r;

  // live registers
  logic                                   commit_pend_r;
  logic      [     IRQ_W-1:0]             irq_raw_r;
  logic      [     IRQ_W-1:0]             irq_en_r;
  logic      [          31:0]             dither_r;
  logic      [           5:0]             cnt_sel_r;
  logic      [   CNT32_W-1:0]             overruns_r;
  logic      [   CNT32_W-1:0]             col_drops_r;
  logic      [   CNT32_W-1:0]             col_done_r;
  logic      [   CNT32_W-1:0]             rec_errs_r;
  logic      [     CAL_W-1:0]             xt_cal_r;
  logic      [          31:0]             wsel_r;
  logic                                   enable_r;
  logic                                   stop_r;
  logic                                   abort_r;
  logic                                   cnt_clear_r;
  logic                                   cal_r;
  logic                                   wsel_write_r;

  // contexts
  ctx_t      [   NUM_CTX-1:0]             ctx_r;
  chan_cfg_t [   NUM_CTX-1:0][NUM_CH-1:0] chan_ctx_r;
  logic      [     CTX_W-1:0]             ctx_cur_r;

  // decode
  logic                                   wr;
  logic                                   rd;
  logic                                   wr_ok;
  logic                                   ctrl_wr;
  logic                                   cnt_clear;
  logic                                   mapped;
  logic                                   is_chan;
  logic      [           5:0]             chan_index;
  logic                                   chan_gate;
  logic      [          31:0]             chan_rdata;
  logic                                   is_tmpl_coarse;
  logic                                   is_tmpl_zoom;
  logic                                   is_walk;
  logic      [           2:0]             tmpl_index;

  // read data
  logic      [          31:0]             rdata;
  logic      [          31:0]             read_data_r;
  logic                                   addr_err_r;
  logic                                   cnt_read;
  logic                                   cnt_read_r;
  logic      [          11:0]             cnt_addr_r;
  logic      [          31:0]             cnt_rdata;

  // commit
  ctx_t                                   shadow_ctx;
  chan_cfg_t [    NUM_CH-1:0]             shadow_chan;
  logic      [   NUM_CTX-1:0]             slot_free;
  logic      [   NUM_CTX-1:0]             ctx_in_use;
  logic      [     CTX_W-1:0]             free_index;
  logic                                   commit_take;
  logic                                   commit_short;
  logic                                   commit_go;
  logic                                   commit_refused;
  logic                                   commit_set;
  logic      [     IRQ_W-1:0]             irq_event;
  logic      [     IRQ_W-1:0]             irq_clear;
  logic      [     IRQ_W-1:0]             irq_written;
  logic      [     CNT32_W:0]             drops_sum;

  // weight read-back
  logic                                   wsel_set;
  logic      [          31:0]             wsel_new;

  // ==========================================================================
  // Address decode
  // ==========================================================================

  assign wr             = i_reg_req & i_reg_write;
  assign rd             = i_reg_req & ~i_reg_write;
  assign is_chan        = (i_reg_addr[11:9] == 3'b001) & (i_reg_addr[1:0] == 2'b00);
  assign chan_index     = i_reg_addr[8:3];
  assign chan_gate      = i_reg_addr[2];
  assign is_tmpl_coarse = (i_reg_addr[11:5] == TMPL_COARSE_PAGE) & (i_reg_addr[1:0] == 2'b00);
  assign is_tmpl_zoom   = (i_reg_addr[11:5] == TMPL_ZOOM_PAGE) & (i_reg_addr[1:0] == 2'b00);
  assign is_walk        = (i_reg_addr[11:5] == WALK_PAGE) & (i_reg_addr[1:0] == 2'b00);
  assign tmpl_index     = i_reg_addr[4:2];

  always_comb begin
    mapped = 1'b1;
    case (i_reg_addr)
      REG_ID, REG_CTRL, REG_STATUS, REG_IRQ_RAW, REG_IRQ_EN, REG_IRQ_STATUS, REG_DITHER,
      REG_LASER_IDLE, REG_OVERRUNS, REG_COL_DROPS, REG_COL_DONE, REG_CNT_SEL,
      REG_CNT_OFFERED, REG_CNT_ACCEPT, REG_CNT_TRUNC, REG_CNT_NOTKEPT, REG_CNT_ORDER,
      REG_CNT_PORT, REG_CNT_CLEAR, REG_XT_CAL, REG_XT_WSEL, REG_XT_WDATA, REG_REC_ERRS,
      REG_PASS_MIN, REG_SHOTS, REG_COLUMNS, REG_ADMIT, REG_TIMING, REG_REF, REG_AMBIENT,
      REG_PEAK, REG_CHAN_EN, REG_XT_CTRL, REG_XT_STEP, REG_XT_ALIGN:
      mapped = 1'b1;
      default:
      mapped = (is_chan && (chan_index < CHAN_LIMIT)) || is_tmpl_coarse || is_tmpl_zoom || is_walk;
    endcase
  end

  assign wr_ok   = wr & mapped;
  assign ctrl_wr = wr_ok && (i_reg_addr == REG_CTRL) && i_reg_strb[0];

  // ==========================================================================
  // Read data
  // ==========================================================================

  always_comb begin
    chan_rdata = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if (chan_index == c[5:0]) begin
        chan_rdata = chan_gate ? gate_r[c] : skew_r[c];
      end
    end
  end

  always_comb begin
    rdata = '0;
    case (i_reg_addr)
      REG_ID:         rdata = ID_VALUE;
      REG_CTRL: begin
        rdata[CTRL_COMMIT] = commit_pend_r;
        rdata[CTRL_CAL]    = cal_r | i_cal_pending;
      end
      REG_STATUS: begin
        rdata[2:0]   = i_seq_state;
        rdata[5:4]   = i_bank_clear;
        rdata[11:8]  = ctx_in_use;
        rdata[13:12] = ctx_cur_r;
        rdata[16]    = (i_seq_state != SEQ_INIT);
        rdata[17]    = i_calibrated;
        rdata[18]    = i_cal_busy;
      end
      REG_IRQ_RAW:    rdata[IRQ_W-1:0] = irq_raw_r;
      REG_IRQ_EN:     rdata[IRQ_W-1:0] = irq_en_r;
      REG_IRQ_STATUS: rdata[IRQ_W-1:0] = irq_raw_r & irq_en_r;
      REG_DITHER:     rdata = dither_r;
      REG_LASER_IDLE: rdata = i_idle_cycles;
      REG_OVERRUNS:   rdata = overruns_r;
      REG_COL_DROPS:  rdata = col_drops_r;
      REG_COL_DONE:   rdata = col_done_r;
      REG_CNT_SEL:    rdata[5:0] = cnt_sel_r;
      REG_XT_CAL:     rdata[CAL_W-1:0] = xt_cal_r;
      REG_XT_WSEL:    rdata = wsel_r;
      REG_XT_WDATA:   rdata = {i_wdata_valid & ~wsel_write_r, 15'd0, i_wdata};
      REG_REC_ERRS:   rdata = rec_errs_r;
      REG_PASS_MIN:   rdata[SHOTS_W-1:0] = PASS_MIN;
      REG_SHOTS:      rdata = shots_r;
      REG_COLUMNS:    rdata = columns_r;
      REG_ADMIT:      rdata = admit_r;
      REG_TIMING:     rdata = timing_r;
      REG_REF:        rdata = ref_r;
      REG_AMBIENT:    rdata = ambient_r;
      REG_PEAK:       rdata = peak_r;
      REG_CHAN_EN:    rdata = chan_en_r;
      REG_XT_CTRL:    rdata = xt_ctrl_r;
      REG_XT_STEP:    rdata = xt_step_r;
      REG_XT_ALIGN:   rdata = xt_align_r;
      default: begin
        if (is_tmpl_coarse) begin
          rdata = tmpl_coarse_r[tmpl_index];
        end else if (is_tmpl_zoom) begin
          rdata = tmpl_zoom_r[tmpl_index];
        end else if (is_walk) begin
          rdata = walk_r[tmpl_index];
        end else if (is_chan && mapped) begin
          rdata = chan_rdata;
        end
      end
    endcase
  end

  // A read returns from flops in the cycle after its request, so that no path
  // runs from the bus address to the read data.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_data_r <= '0;
    end else if (rd) begin
      read_data_r <= mapped ? rdata : '0;
    end
  end

  // The error is the decode of the previous cycle's address, taken in every
  // cycle and in reset too. An APB write whose setup phase fell in reset then
  // still gets the error of its own address in the first cycle after reset.
  always_ff @(posedge i_clk) begin
    addr_err_r <= ~mapped;
  end

  // The event counters reach this file one cycle after CNT_SEL changes, so a
  // counter read samples them in the cycle after its request, as its data
  // leaves. A read set up right after a CNT_SEL write then sees the new lane.
  assign cnt_read = (i_reg_addr == REG_CNT_OFFERED) || (i_reg_addr == REG_CNT_ACCEPT) ||
      (i_reg_addr == REG_CNT_TRUNC) || (i_reg_addr == REG_CNT_NOTKEPT) ||
      (i_reg_addr == REG_CNT_ORDER) || (i_reg_addr == REG_CNT_PORT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_read_r <= 1'b0;
      cnt_addr_r <= '0;
    end else if (rd) begin
      cnt_read_r <= cnt_read;
      cnt_addr_r <= i_reg_addr;
    end
  end

  always_comb begin
    case (cnt_addr_r)
      REG_CNT_OFFERED: cnt_rdata = i_cnt_offered;
      REG_CNT_ACCEPT:  cnt_rdata = i_cnt_accepted;
      REG_CNT_TRUNC:   cnt_rdata = i_cnt_trunc;
      REG_CNT_NOTKEPT: cnt_rdata = i_cnt_notkept;
      REG_CNT_ORDER:   cnt_rdata = i_cnt_order;
      default:         cnt_rdata = i_cnt_port;
    endcase
  end

  assign o_reg_rdata = cnt_read_r ? cnt_rdata : read_data_r;
  assign o_reg_err   = addr_err_r;

  // ==========================================================================
  // Shadow set
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shots_r       <= RST_SHOTS;
      columns_r     <= RST_COLUMNS;
      admit_r       <= RST_ADMIT;
      timing_r      <= RST_TIMING;
      ref_r         <= RST_REF;
      ambient_r     <= RST_AMBIENT;
      peak_r        <= RST_PEAK;
      chan_en_r     <= RST_CHAN_EN;
      xt_ctrl_r     <= RST_XT_CTRL;
      xt_step_r     <= RST_XT_STEP;
      xt_align_r    <= RST_XT_ALIGN;
      tmpl_coarse_r <= RST_TMPL_COARSE;
      tmpl_zoom_r   <= RST_TMPL_ZOOM;
      walk_r        <= RST_WALK;
      for (int c = 0; c < NUM_CH; c++) begin
        skew_r[c] <= RST_SKEW;
        gate_r[c] <= RST_GATE;
      end
    end else if (wr_ok) begin
      case (i_reg_addr)
        REG_SHOTS: shots_r <= merge_strobes(shots_r, i_reg_wdata, i_reg_strb, MASK_SHOTS);
        REG_COLUMNS: columns_r <= merge_strobes(columns_r, i_reg_wdata, i_reg_strb, MASK_COLUMNS);
        REG_ADMIT: admit_r <= merge_strobes(admit_r, i_reg_wdata, i_reg_strb, MASK_ADMIT);
        REG_TIMING: timing_r <= merge_strobes(timing_r, i_reg_wdata, i_reg_strb, MASK_TIMING);
        REG_REF: ref_r <= merge_strobes(ref_r, i_reg_wdata, i_reg_strb, MASK_REF);
        REG_AMBIENT: ambient_r <= merge_strobes(ambient_r, i_reg_wdata, i_reg_strb, MASK_AMBIENT);
        REG_PEAK: peak_r <= merge_strobes(peak_r, i_reg_wdata, i_reg_strb, MASK_PEAK);
        REG_CHAN_EN: chan_en_r <= merge_strobes(chan_en_r, i_reg_wdata, i_reg_strb, '1);
        REG_XT_CTRL: xt_ctrl_r <= merge_strobes(xt_ctrl_r, i_reg_wdata, i_reg_strb, MASK_XT_CTRL);
        REG_XT_STEP: xt_step_r <= merge_strobes(xt_step_r, i_reg_wdata, i_reg_strb, '1);
        REG_XT_ALIGN:
        xt_align_r <= merge_strobes(xt_align_r, i_reg_wdata, i_reg_strb, MASK_XT_ALIGN);
        default: begin
          if (is_tmpl_coarse) begin
            tmpl_coarse_r[tmpl_index] <=
                merge_strobes(tmpl_coarse_r[tmpl_index], i_reg_wdata, i_reg_strb, '1);
          end
          if (is_tmpl_zoom) begin
            tmpl_zoom_r[tmpl_index] <=
                merge_strobes(tmpl_zoom_r[tmpl_index], i_reg_wdata, i_reg_strb, '1);
          end
          if (is_walk) begin
            walk_r[tmpl_index] <= merge_strobes(walk_r[tmpl_index], i_reg_wdata, i_reg_strb, '1);
          end
          for (int c = 0; c < NUM_CH; c++) begin
            if (is_chan && chan_index == c[5:0]) begin
              if (chan_gate) begin
                gate_r[c] <= merge_strobes(gate_r[c], i_reg_wdata, i_reg_strb, MASK_GATE);
              end else begin
                skew_r[c] <= merge_strobes(skew_r[c], i_reg_wdata, i_reg_strb, MASK_SKEW);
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

  // each byte of IRQ_RAW clears only under its own strobe
  assign irq_written = IRQ_W'(merge_strobes('0, i_reg_wdata, i_reg_strb, MASK_IRQ));
  assign irq_clear = (wr_ok && i_reg_addr == REG_IRQ_RAW) ? irq_written : '0;

  assign commit_set = ctrl_wr && i_reg_wdata[CTRL_COMMIT];

  // a buffer drop and lost columns can land in one cycle
  assign drops_sum = {1'b0, col_drops_r} + (CNT32_W + 1)'(i_col_drop)
                     + (i_lost_valid ? (CNT32_W + 1)'(i_lost_count) : '0);

  always_comb begin
    irq_event                 = '0;
    irq_event[IRQ_COL_READY]  = i_col_ready;
    irq_event[IRQ_COL_DROP]   = i_col_drop || i_lost_valid;
    irq_event[IRQ_OVERRUN]    = i_overrun;
    irq_event[IRQ_STOPPED]    = i_stopped;
    irq_event[IRQ_PORT_ERR]   = i_port_err;
    irq_event[IRQ_COMMIT]     = commit_go;
    irq_event[IRQ_REC_ERR]    = i_rec_err;
    irq_event[IRQ_CAL_DONE]   = i_cal_done;
    irq_event[IRQ_COMMIT_ERR] = commit_refused;
  end

  // The counter clear is registered to keep the register bus off the counter
  // flops of ingress and admission. The counting lanes keep one cycle of
  // increments, so a read set up right after the write sees the clear as if
  // it had acted at the end of the write.
  assign cnt_clear = wr && (i_reg_addr == REG_CNT_CLEAR) && i_reg_strb[0] && i_reg_wdata[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_raw_r   <= '0;
      irq_en_r    <= '0;
      dither_r    <= RST_DITHER;
      cnt_sel_r   <= '0;
      xt_cal_r    <= RST_XT_CAL[CAL_W-1:0];
      overruns_r  <= '0;
      col_drops_r <= '0;
      col_done_r  <= '0;
      rec_errs_r  <= '0;
      enable_r    <= 1'b0;
      stop_r      <= 1'b0;
      abort_r     <= 1'b0;
      cnt_clear_r <= 1'b0;
      cal_r       <= 1'b0;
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
      if (wr_ok && i_reg_addr == REG_XT_CAL) begin
        xt_cal_r <= CAL_W'(merge_strobes(32'(xt_cal_r), i_reg_wdata, i_reg_strb, MASK_XT_CAL));
      end

      if (i_overrun) begin
        overruns_r <= sat_inc(overruns_r);
      end
      if (i_col_drop || i_lost_valid) begin
        col_drops_r <= drops_sum[CNT32_W] ? '1 : drops_sum[CNT32_W-1:0];
      end
      if (i_col_done) begin
        col_done_r <= sat_inc(col_done_r);
      end
      if (i_rec_err) begin
        rec_errs_r <= sat_inc(rec_errs_r);
      end

      // command pulses, one cycle after the access phase
      enable_r    <= ctrl_wr && i_reg_wdata[CTRL_ENABLE];
      stop_r      <= ctrl_wr && i_reg_wdata[CTRL_STOP];
      abort_r     <= ctrl_wr && i_reg_wdata[CTRL_ABORT];
      cal_r       <= ctrl_wr && i_reg_wdata[CTRL_CAL];
      cnt_clear_r <= cnt_clear;
    end
  end

  // ==========================================================================
  // Weight read-back
  // ==========================================================================

  // XT_WDATA shows the weight register of the canceller as it stands. Its
  // valid level falls two cycles after the XT_WSEL write, so the done bit is
  // masked in the cycle right after it, where an APB read set up directly
  // after the write would otherwise report the previous fetch as done.
  assign wsel_set = wr_ok && (i_reg_addr == REG_XT_WSEL);
  assign wsel_new = merge_strobes(wsel_r, i_reg_wdata, i_reg_strb, MASK_XT_WSEL);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wsel_r       <= '0;
      wsel_write_r <= 1'b0;
    end else begin
      wsel_write_r <= wsel_set;
      if (wsel_set) begin
        wsel_r <= wsel_new;
      end
    end
  end

  // ==========================================================================
  // Contexts and commit
  // ==========================================================================

  assign shadow_ctx = make_ctx(
      shots_r,
      columns_r,
      admit_r,
      timing_r,
      ref_r,
      ambient_r,
      peak_r,
      xt_ctrl_r,
      xt_step_r,
      xt_align_r,
      tmpl_coarse_r,
      tmpl_zoom_r,
      walk_r
  );

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      shadow_chan[c] = make_chan(skew_r[c], gate_r[c], chan_en_r[c]);
    end
  end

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
  assign commit_take = commit_pend_r && (|slot_free) && (i_col_boundary || i_seq_state == SEQ_IDLE);

  // A pass shorter than the DSP work of a period would hold the laser at every
  // boundary, so such a commit is refused rather than clamped.
  assign commit_short = (shadow_ctx.shots_coarse < PASS_MIN) || (shadow_ctx.shots_zoom < PASS_MIN);
  assign commit_go = commit_take && !commit_short;
  assign commit_refused = commit_take && commit_short;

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
            RST_XT_CTRL,
            RST_XT_STEP,
            RST_XT_ALIGN,
            RST_TMPL_COARSE,
            RST_TMPL_ZOOM,
            RST_WALK
        );
        for (int c = 0; c < NUM_CH; c++) begin
          chan_ctx_r[s][c] <= make_chan(RST_SKEW, RST_GATE, RST_CHAN_EN[c]);
        end
      end
    end else begin
      if (commit_set) begin
        commit_pend_r <= 1'b1;
      end else if (commit_take) begin
        commit_pend_r <= 1'b0;
      end

      if (commit_go) begin
        ctx_r[free_index]      <= shadow_ctx;
        chan_ctx_r[free_index] <= shadow_chan;
        ctx_cur_r              <= free_index;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_ctx         = ctx_r;
  assign o_chan_ctx    = chan_ctx_r;
  assign o_ctx_cur     = ctx_cur_r;
  assign o_irq         = |(irq_raw_r & irq_en_r);
  assign o_enable      = enable_r;
  assign o_stop        = stop_r;
  assign o_abort       = abort_r;
  assign o_dither_en   = dither_r[0];
  assign o_dither_seed = (dither_r[31:16] == '0) ? 16'd1 : dither_r[31:16];
  assign o_cnt_sel     = cnt_sel_r;
  assign o_cnt_clear   = cnt_clear_r;
  assign o_cal         = cal_r;
  assign o_cal_cols    = (xt_cal_r == '0) ? CAL_W'(1) : xt_cal_r;
  assign o_wsel_write  = wsel_write_r;
  assign o_wsel_ch     = wsel_r[CH_W-1:0];
  assign o_wsel_tap    = wsel_r[11:8];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // verilog_format: off
`ifndef SYNTHESIS
  initial begin
    assert (RST_SHOTS[11:0] >= PASS_MIN && RST_SHOTS[27:16] >= PASS_MIN)
    else $fatal(1, "reset shot counts below the minimum pass of %0d", PASS_MIN_SHOTS);
  end

  a_commit_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_go |-> !i_ctx_busy[free_index] && free_index != ctx_cur_r);

  // a refused commit writes no slot and keeps the current context
  a_refused_no_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_refused |=> $stable(ctx_r) && $stable(chan_ctx_r) && $stable(ctx_cur_r));

  a_refused_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit_refused && !commit_set |=> !commit_pend_r);

  // every context keeps both passes at or above the minimum
  for (genvar s = 0; s < NUM_CTX; s++) begin : g_ctx_pass
    a_pass_min :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ctx_r[s].shots_coarse >= PASS_MIN && ctx_r[s].shots_zoom >= PASS_MIN);
  end

  // a slot in use by a column never changes
  for (genvar s = 0; s < NUM_CTX; s++) begin : g_ctx_stable
    a_busy_slot_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctx_busy[s] |=> $stable(ctx_r[s]) && $stable(chan_ctx_r[s]));
  end

  // the canceller drops valid in the cycle after the fetch pulse
  a_wdata_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wsel_write_r |=> !i_wdata_valid);

  a_current_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(ctx_cur_r));

  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_reg_req));

  // the sequencer loses at most its coarse and its queued column
  a_lost_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_lost_valid |-> i_lost_count inside {2'd1, 2'd2});
  a_lost_strobe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_lost_valid |-> i_lost_count == '0);

  a_bus_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reg_req |-> !$isunknown({i_reg_write, i_reg_addr}));
`endif
// verilog_format: on

endmodule
